// Status record check at every job completion
`timescale 1ns / 1ps

module wf_tb_job_chk (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic          psel,
    input logic          penable,
    input logic          pwrite,
    input logic   [11:0] paddr,
    input logic   [31:0] prdata,
    input logic          pready,
    input logic          pslverr
);

  `include "wf_regs.vh"

  localparam int StatusOffsetWords = 4;
  localparam int MaxAdvance = 16;

  typedef struct {
    logic [31:0] code;
    logic [31:0] steps;
    logic [31:0] stepping;
    logic [63:0] pairs;
  } record_t;

  typedef struct {
    logic [31:0] desc;
    int          count;
    int          first;
  } job_t;

  job_t jobs[$];
  record_t records[$];
  int next_job = 0;
  logic [31:0] jobs_done = 0;
  longint used[logic [28:0]];
  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("job check at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_tb_job_chk: ERROR %s", cycle, text);
  endfunction

  // Read the model's completed jobs: "job DESC LAYERS", then "layer CODE STEPS STEPPING PAIRS"
  function automatic int load(input string path);
    int fd;
    string line;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", path));
      return -1;
    end
    forever begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", kind) != 1 || kind.substr(0, 0) == "#") continue;
      if (kind == "job") begin
        job_t job;
        if ($sscanf(line, "job %h %h", job.desc, job.count) != 2)
          report($sformatf("bad line in %s: %s", path, line));
        job.first = records.size();
        jobs.push_back(job);
      end else if (kind == "layer") begin
        record_t record;
        if ($sscanf(line, "layer %h %h %h %h", record.code, record.steps, record.stepping,
                    record.pairs) != 4)
          report($sformatf("bad line in %s: %s", path, line));
        records.push_back(record);
      end else begin
        report($sformatf("bad line in %s: %s", path, line));
      end
    end
    $fclose(fd);
    return jobs.size();
  endfunction

  // Check every record of the next completed job in the memory as it is now
  function automatic void check_job(input logic [31:0] value);
    job_t job;
    int bad = 0;
    if (next_job >= jobs.size()) begin
      report($sformatf("JOBS_DONE reads %0d, but the model completes only %0d jobs", value,
                       jobs.size()));
      return;
    end
    job = jobs[next_job];
    next_job++;
    for (int layer = 0; layer < job.count; layer++) begin
      logic [28:0] base;
      logic [63:0] words[4];
      record_t want;
      string where;
      base = 29'((job.desc + 32'(layer) * 64) >> 3) + StatusOffsetWords;
      want = records[job.first + layer];
      where = $sformatf("job %08h layer %0d at JOBS_DONE %0d", job.desc, layer, value);

      // Every word needs an OKAY to a write made after the record's last use
      for (int k = 0; k < 4; k++) begin
        longint okay;
        okay = tb_top.u_mem.answered_at(base + 29'(k));
        words[k] = tb_top.u_mem.peek(base + 29'(k));
        if (okay < 0 || okay >= cycle ||
            (used.exists(base + 29'(k)) && okay <= used[base + 29'(k)])) begin
          report($sformatf("%s: status word %08h has no OKAY response yet", where,
                           32'(base + 29'(k)) << 3));
          bad++;
        end
        used[base+29'(k)] = cycle;
      end

      // Compare the exact fields with the model
      if (words[0][31:0] != want.code || words[0][63:32] == 0 || words[1][31:0] != want.stepping ||
          words[2][63:32] != want.steps || words[3] != want.pairs) begin
        report({$sformatf("%s: CODE %0h TOTAL %0d STEPPING %0d STEPS %0d PAIRS %0d", where,
                          words[0][31:0], words[0][63:32], words[1][31:0], words[2][63:32],
                          words[3]),
                $sformatf(", expected CODE %0h STEPPING %0d STEPS %0d PAIRS %0d", want.code,
                          want.stepping, want.steps, want.pairs)});
        bad++;
      end
    end
    if (bad == 0)
      tb_top.u_script.note($sformatf(
                           "job %08h of %0d layers: status records in memory at JOBS_DONE %0d",
                           job.desc,
                           job.count,
                           value
                           ));
  endfunction

  // Give the completed jobs checked so far against those the model expects
  function automatic string summary();
    return $sformatf("%0d of %0d completed jobs checked at JOBS_DONE", next_job, jobs.size());
  endfunction

  function automatic bit all_seen();
    return next_job == jobs.size();
  endfunction

  // JOBS_DONE restarts from 0 at reset
  always @(negedge rst_n) jobs_done = 0;

  // Watch every completed read of JOBS_DONE, the background reads of the APB host included
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && !pwrite && !pslverr && paddr == REG_JOBS_DONE &&
        prdata != jobs_done) begin
      logic [31:0] advance;
      advance = prdata - jobs_done;
      if (advance > MaxAdvance) begin
        report($sformatf("JOBS_DONE went from %0d to %0d", jobs_done, prdata));
      end else begin
        for (int i = 0; i < int'(advance); i++) check_job(jobs_done + 32'(i) + 1);
      end
      jobs_done = prdata;
    end
  end

endmodule
