// Radar SoC memory model
`timescale 1ns / 1ps

module wf_rdr_tb_axi_mem (
    input logic   clk,
    input logic   rst_n,
    input longint cycle,

    input  logic [ 3:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic        awvalid,
    output logic        awready,
    input  logic [63:0] wdata,
    input  logic        wlast,
    input  logic        wvalid,
    output logic        wready,
    output logic [ 3:0] bid,
    output logic [ 1:0] bresp,
    output logic        bvalid,
    input  logic        bready,
    input  logic [ 3:0] arid,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic        arvalid,
    output logic        arready,
    output logic [ 3:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,
    output logic        rvalid,
    input  logic        rready
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [63:0] Unwritten = 64'hDEAD_BEEF_DEAD_BEEF;

  typedef struct {
    logic [31:0] addr;
    int          beats;
    logic [3:0]  id;
    longint      due;
    bit          err;
  } burst_t;

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
  } range_t;

  // Storage and write log
  logic [63:0] mem[logic [28:0]];
  int stored[logic [28:0]];
  int touched[logic [28:0]];
  bit once_word[logic [28:0]];
  bit never_word[logic [28:0]];

  // Settings
  int latency = 40;
  int ready_pct = 80;
  logic [31:0] rng = 32'h2545_F491;

  // Armed error injections
  longint rd_err_at[$];
  longint wr_err_at[$];
  range_t rd_err_range[$];
  range_t wr_err_range[$];

  // Statistics
  longint rd_bursts = 0;
  longint wr_bursts = 0;
  longint rd_beats = 0;
  longint wr_beats = 0;
  longint rd_err_sent = 0;
  longint wr_err_sent = 0;
  longint dropped = 0;

  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;

  // Transactions in flight
  burst_t ar_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  logic [63:0] w_q[$];
  int read_beat;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("memory at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_rdr_tb_axi_mem: ERROR %s", cycle, text);
  endfunction

  function automatic bit chance();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (rng % 100) < ready_pct;
  endfunction

  function automatic void configure(input int cycles, input int percent, input int seed);
    latency = cycles < 1 ? 1 : cycles;
    ready_pct = percent < 1 ? 1 : (percent > 100 ? 100 : percent);
    rng = 32'h2545_F491 ^ seed;
    if (rng == 0) rng = 1;
  endfunction

  // Backdoor access for the front end model and the end-of-case checks
  function automatic logic [63:0] peek(input logic [31:0] addr);
    return mem.exists(addr[31:3]) ? mem[addr[31:3]] : Unwritten;
  endfunction

  function automatic void poke(input logic [31:0] addr, input logic [63:0] data);
    mem[addr[31:3]] = data;
  endfunction

  function automatic int stored_count(input logic [31:0] addr);
    return stored.exists(addr[31:3]) ? stored[addr[31:3]] : 0;
  endfunction

  function automatic int touched_count(input logic [31:0] addr);
    return touched.exists(addr[31:3]) ? touched[addr[31:3]] : 0;
  endfunction

  // Mark words of the once and never lines, so that a breach is reported when it happens
  function automatic void watch(input bit once, input logic [31:0] addr, input int words);
    for (int i = 0; i < words; i++) begin
      logic [31:0] word_addr;
      word_addr = addr + 32'(i) * 8;
      if (once) once_word[word_addr[31:3]] = 1;
      else never_word[word_addr[31:3]] = 1;
    end
  endfunction

  // Load the case image: @ lines give a byte address, other lines one word each
  function automatic int load_image(input string path);
    int fd;
    int words = 0;
    logic [31:0] addr = 0;
    string line;
    string token;
    logic [63:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", path));
      return -1;
    end
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s", token) != 1) continue;
      if (token[0] == "#") continue;
      if (token[0] == "@") begin
        if ($sscanf(token.substr(1, token.len() - 1), "%h", value) != 1)
          report($sformatf("bad address line '%s' in %s", token, path));
        addr = value[31:0];
        if (addr[2:0] != 0) report($sformatf("address %08h in %s is not word aligned", addr, path));
      end else begin
        if ($sscanf(token, "%h", value) != 1)
          report($sformatf("bad data line '%s' in %s", token, path));
        mem[addr[31:3]] = value;
        addr += 8;
        words++;
      end
    end
    $fclose(fd);
    return words;
  endfunction

  function automatic bit overlaps(input range_t range, input logic [31:0] addr, input int beats);
    logic [32:0] lo;
    logic [32:0] hi;
    lo = {1'b0, addr};
    hi = lo + 33'(beats) * 8 - 1;
    return lo <= {1'b0, range.hi} && {1'b0, range.lo} <= hi;
  endfunction

  // Take the first armed injection that applies to this burst
  function automatic bit take_error(input bit write, input longint index, input logic [31:0] addr,
                                    input int beats);
    if (write) begin
      foreach (wr_err_at[i]) begin
        if (wr_err_at[i] == index) begin
          wr_err_at.delete(i);
          return 1;
        end
      end
      foreach (wr_err_range[i]) begin
        if (overlaps(wr_err_range[i], addr, beats)) begin
          wr_err_range.delete(i);
          return 1;
        end
      end
    end else begin
      foreach (rd_err_at[i]) begin
        if (rd_err_at[i] == index) begin
          rd_err_at.delete(i);
          return 1;
        end
      end
      foreach (rd_err_range[i]) begin
        if (overlaps(rd_err_range[i], addr, beats)) begin
          rd_err_range.delete(i);
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Arm an error on the n-th burst of a kind from now on (n = 1 is the next one)
  function automatic void arm_nth(input bit write, input int n);
    if (write) wr_err_at.push_back(wr_bursts + n);
    else rd_err_at.push_back(rd_bursts + n);
  endfunction

  function automatic void arm_range(input bit write, input logic [31:0] lo, input logic [31:0] hi);
    if (write) wr_err_range.push_back('{lo, hi});
    else rd_err_range.push_back('{lo, hi});
  endfunction

  function automatic int armed_errors();
    return rd_err_at.size() + wr_err_at.size() + rd_err_range.size() + wr_err_range.size();
  endfunction

  function automatic int in_flight();
    return ar_q.size() + aw_q.size() + b_q.size() + w_q.size();
  endfunction

  function automatic string outstanding();
    return $sformatf(
        "%0d read bursts, %0d write bursts awaiting data, %0d awaiting response, %0d loose W beats",
        ar_q.size(),
        aw_q.size(),
        b_q.size(),
        w_q.size()
    );
  endfunction

  // Drop every transaction in flight on reset, as ARESETn does; the contents stay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped += ar_q.size() + aw_q.size() + b_q.size();
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      w_q.delete();
      read_beat = 0;
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      rid <= 0;
      rdata <= 0;
      rresp <= 0;
      rlast <= 0;
      bvalid <= 0;
      bid <= 0;
      bresp <= 0;
    end else begin

      // Accept a read burst
      if (arvalid && arready) begin
        burst_t burst;
        rd_bursts++;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.id = arid;
        burst.due = cycle + latency;
        burst.err = take_error(0, rd_bursts, araddr, burst.beats);
        ar_q.push_back(burst);
      end

      // Retire the read beat taken at this edge
      if (rvalid && rready) begin
        rd_beats++;
        if (rresp != RespOkay) rd_err_sent++;
        read_beat++;
        if (read_beat == ar_q[0].beats) begin
          void'(ar_q.pop_front());
          read_beat = 0;
        end
      end

      // Present the next read beat, with random gaps
      if (!(rvalid && !rready)) begin
        if (ar_q.size() != 0 && ar_q[0].due <= cycle + 1 && chance()) begin
          logic [31:0] beat_addr;
          beat_addr = ar_q[0].addr + 32'(read_beat) * 8;
          rvalid <= 1;
          rid <= ar_q[0].id;
          rdata <= peek(beat_addr);
          rresp <= ar_q[0].err ? RespSlverr : RespOkay;
          rlast <= (read_beat == ar_q[0].beats - 1);
        end else begin
          rvalid <= 0;
        end
      end

      // Accept a write burst address and log the words it touches
      if (awvalid && awready) begin
        burst_t burst;
        wr_bursts++;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.id = awid;
        burst.due = cycle + latency;
        burst.err = take_error(1, wr_bursts, awaddr, burst.beats);
        for (int i = 0; i < burst.beats; i++) begin
          logic [31:0] word_addr;
          word_addr = awaddr + 32'(i) * 8;
          touched[word_addr[31:3]] = touched_count(word_addr) + 1;
          if (never_word.exists(word_addr[31:3]))
            report($sformatf("write burst at %08h touches %08h of a never region", awaddr,
                             word_addr));
        end
        aw_q.push_back(burst);
      end

      // Buffer write data, which may arrive ahead of its address
      if (wvalid && wready) begin
        wr_beats++;
        w_q.push_back(wdata);
      end

      // Commit a burst once its address and every beat are here; an errored burst stores nothing
      if (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
        burst_t head;
        head = aw_q.pop_front();
        for (int i = 0; i < head.beats; i++) begin
          logic [63:0] data;
          logic [31:0] word_addr;
          data = w_q.pop_front();
          word_addr = head.addr + 32'(i) * 8;
          if (!head.err) begin
            mem[word_addr[31:3]] = data;
            stored[word_addr[31:3]] = stored_count(word_addr) + 1;
            if (once_word.exists(word_addr[31:3]) && stored[word_addr[31:3]] == 2)
              report($sformatf("second write of %08h in a once region, burst at %08h", word_addr,
                               head.addr));
          end
        end
        if (head.due < cycle + 1) head.due = cycle + 1;
        b_q.push_back(head);
      end

      // Retire and present write responses
      if (bvalid && bready) begin
        if (bresp != RespOkay) wr_err_sent++;
        void'(b_q.pop_front());
      end
      if (!(bvalid && !bready)) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle + 1 && chance()) begin
          bvalid <= 1;
          bid <= b_q[0].id;
          bresp <= b_q[0].err ? RespSlverr : RespOkay;
        end else begin
          bvalid <= 0;
        end
      end

      // Draw the ready levels of the next cycle
      arready <= chance();
      awready <= chance();
      wready  <= chance();
    end
  end

endmodule
