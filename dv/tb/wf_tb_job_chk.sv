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
    input logic   [31:0] pwdata,
    input logic   [ 3:0] pstrb,
    input logic   [31:0] prdata,
    input logic          pready,
    input logic          pslverr,
    input logic          irq
);

  `include "wf_regs.vh"

  localparam int StatusOffsetWords = 4;
  localparam int MaxAdvance = 16;

  // JOBS_DONE and IRQ_STATUS.JOB change exactly this many cycles after the B
  // handshake of the last status record of a job (irq_job)
  localparam int IrqJob = 3;

  // A read more than this many cycles after the previous one can come IrqJob or
  // more cycles after the change, and then a record answered in the cycle of
  // the change still passes, so such jobs are counted apart
  localparam int ExactGap = IrqJob;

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
  record_t later[logic [31:0]];
  bit later_judged[logic [31:0]];
  int next_job = 0;
  logic [31:0] jobs_done = 0;
  longint used[logic [28:0]];

  // Port view of the job interrupt
  logic irq_enable_job = 0;
  longint enable_changed = -1;
  longint job_cleared = -1;
  longint last_read = -1;
  int late_jobs = 0;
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

  // Read the model's completed jobs: "job DESC LAYERS", then "layer CODE STEPS STEPPING PAIRS".
  // "record DESC CODE STEPS STEPPING PAIRS" gives a layer after a failing one whose record
  // is written only if its address went out before the error response.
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
      end else if (kind == "record") begin
        record_t record;
        logic [31:0] desc;
        if ($sscanf(line, "record %h %h %h %h %h", desc, record.code, record.steps,
                    record.stepping, record.pairs) != 5)
          report($sformatf("bad line in %s: %s", path, line));
        later[desc] = record;
      end else begin
        report($sformatf("bad line in %s: %s", path, line));
      end
    end
    $fclose(fd);
    return jobs.size();
  endfunction

  // Compare the exact fields of a record with the model
  function automatic bit fields_match(input logic [63:0] words[4], input record_t want,
                                      input string where);
    if (words[0][31:0] != want.code || words[0][63:32] == 0 || words[1][31:0] != want.stepping ||
        words[2][63:32] != want.steps || words[3] != want.pairs) begin
      report({$sformatf("%s: CODE %0h TOTAL %0d STEPPING %0d STEPS %0d PAIRS %0d", where,
                        words[0][31:0], words[0][63:32], words[1][31:0], words[2][63:32],
                        words[3]),
              $sformatf(", expected CODE %0h STEPPING %0d STEPS %0d PAIRS %0d", want.code,
                        want.stepping, want.steps, want.pairs)});
      return 0;
    end
    return 1;
  endfunction

  // Judge the record of a layer after a failing one once the drain has ended. Its record is
  // written in full with OKAY responses if its address went out before the error response
  // (sent), and otherwise not written after the layer was pushed.
  function automatic void check_record(input logic [31:0] desc, input bit sent,
                                       input longint pushed, input string where);
    logic [28:0] base;
    logic [63:0] words[4];
    int bad = 0;
    if (!later.exists(desc)) begin
      if (sent) tb_top.u_script.note({"job check: no model fields for the record of ", where});
      return;
    end
    later_judged[desc] = 1;
    base = 29'(desc >> 3) + StatusOffsetWords;
    for (int k = 0; k < 4; k++) begin
      longint okay;
      okay = tb_top.u_mem.answered_at(base + 29'(k));
      words[k] = tb_top.u_mem.peek(base + 29'(k));
      if (sent && okay <= pushed) begin
        report($sformatf("record of %s: status word %08h has no OKAY response", where,
                         32'(base + 29'(k)) << 3));
        bad++;
      end else if (!sent && okay > pushed) begin
        report($sformatf("record of %s: status word %08h written at cycle %0d after the error",
                         where, 32'(base + 29'(k)) << 3, okay));
        bad++;
      end
    end
    if (sent && bad == 0 && !fields_match(words, later[desc], {"record of ", where})) bad++;
    if (bad == 0 && sent)
      tb_top.u_script.note({"job check: record of ", where, " written in full before the error"});
    else if (bad == 0)
      tb_top.u_script.note({"job check: record of ", where, " not written after the error"});
  endfunction

  // Check every record of the next completed job in the memory as it is now.
  // Every OKAY must come at least IrqJob cycles before the read that shows the
  // job, because the count changes exactly that long after the last record's
  // response. A record answered in or after the cycle the count changes then
  // fails whenever the read follows the previous one within ExactGap cycles.
  function automatic void check_job(input logic [31:0] value);
    job_t job;
    int bad = 0;
    longint latest = -1;
    longint deadline;
    deadline = cycle - IrqJob;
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
        if (okay > latest) latest = okay;
        if (okay < 0 || (used.exists(base + 29'(k)) && okay <= used[base + 29'(k)])) begin
          report($sformatf("%s: status word %08h has no OKAY response yet", where,
                           32'(base + 29'(k)) << 3));
          bad++;
        end else if (okay > deadline) begin
          report($sformatf("%s: status word %08h has its OKAY at cycle %0d, after cycle %0d",
                           where, 32'(base + 29'(k)) << 3, okay, deadline));
          bad++;
        end
        used[base+29'(k)] = cycle;
      end

      // Compare the exact fields with the model
      if (!fields_match(words, want, where)) bad++;
    end
    if (bad == 0)
      tb_top.u_script.note($sformatf(
                           "job %08h of %0d layers: status records in memory at JOBS_DONE %0d, last OKAY at cycle %0d",
                           job.desc,
                           job.count,
                           value,
                           latest
                           ));
  endfunction

  // Give the completed jobs checked so far against those the model expects
  function automatic string summary();
    return $sformatf("%0d of %0d completed jobs checked at JOBS_DONE, %0d of them more than %0d cycles after the previous read, %0d of %0d records after a failing layer judged",
                     next_job, jobs.size(), late_jobs, ExactGap, later_judged.size(),
                     later.size());
  endfunction

  function automatic bit all_seen();
    return next_job == jobs.size() && later_judged.size() == later.size();
  endfunction

  // Forget the port view at reset, where JOBS_DONE and IRQ_ENABLE return to 0
  always @(negedge rst_n) begin
    jobs_done = 0;
    irq_enable_job = 0;
    enable_changed = cycle;
  end

  // Watch every completed read of JOBS_DONE, the background reads of the APB host included,
  // and the writes that can lower the job interrupt
  always @(posedge clk) begin
    logic apb_done;
    apb_done = rst_n && psel && penable && pready && !pslverr;

    // Track the job enable and the clears of the job bit
    if (apb_done && pwrite && paddr == REG_IRQ_ENABLE && pstrb[0]) begin
      if (irq_enable_job != pwdata[IRQ_JOB_DONE_BIT]) enable_changed = cycle;
      irq_enable_job = pwdata[IRQ_JOB_DONE_BIT];
    end
    if (apb_done && pwrite && paddr == REG_IRQ_STATUS && pstrb[0] && pwdata[IRQ_JOB_DONE_BIT])
      job_cleared = cycle;

    if (apb_done && !pwrite && paddr == REG_JOBS_DONE) begin
      if (prdata != jobs_done) begin
        logic [31:0] advance;
        advance = prdata - jobs_done;
        if (last_read < 0 || cycle - last_read > ExactGap) late_jobs += int'(advance);

        // Require irq with the count when nothing since the last read could have lowered it,
        // because IRQ_STATUS.JOB is set in the same cycle as JOBS_DONE advances
        if (irq_enable_job && !irq && last_read >= 0 && enable_changed < last_read &&
            job_cleared < last_read)
          report($sformatf(
                 "JOBS_DONE reads %0d with irq low, the job interrupt enabled and IRQ_STATUS.JOB not cleared since cycle %0d",
                 prdata,
                 last_read
                 ));

        if (advance > MaxAdvance) begin
          report($sformatf("JOBS_DONE went from %0d to %0d", jobs_done, prdata));
        end else begin
          for (int i = 0; i < int'(advance); i++) check_job(jobs_done + 32'(i) + 1);
        end
        jobs_done = prdata;
      end
      last_read = cycle;
    end
  end

endmodule
