// SoC memory AXI4 slave model
`timescale 1ns / 1ps

module wf_tb_axi_mem (
    input logic   clk,
    input logic   rst_n,
    input longint cycle,

    input  logic [ 3:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic        awlock,
    input  logic [ 3:0] awcache,
    input  logic [ 2:0] awprot,
    input  logic        awvalid,
    output logic        awready,
    input  logic [63:0] wdata,
    input  logic [ 7:0] wstrb,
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
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic        arlock,
    input  logic [ 3:0] arcache,
    input  logic [ 2:0] arprot,
    input  logic        arvalid,
    output logic        arready,
    output logic [ 3:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,
    output logic        rvalid,
    input  logic        rready,

    input logic        dsp_valid,
    input logic [31:0] dsp_addr,
    input logic [63:0] dsp_data
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int MaxReadBursts = 8;
  localparam int MaxReadBeats = 64;
  localparam int MaxWriteBursts = 8;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
    logic [3:0]  id;
    longint      due;
    bit          fail;
    logic [1:0]  resp;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } beat_t;

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
  } range_t;

  // Storage and settings
  logic [63:0] mem[logic [28:0]];
  bit block_written[logic [28:0]];
  longint answered[logic [28:0]];
  int latency = 40;
  int ready_pct = 80;
  logic [31:0] rng = 32'h1234_5678;
  range_t rd_err[$];
  range_t wr_err[$];
  logic [31:0] rd_err_burst[$];
  logic [31:0] wr_err_burst[$];
  logic [1:0] wr_err_resp[$];
  int write_delay = 0;
  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;

  // Transaction state
  burst_t ar_q[$];
  burst_t aw_q[$];
  beat_t w_q[$];
  burst_t b_q[$];
  logic [1:0] b_resp_q[$];
  int read_beat;
  int read_beats_open;
  int writes_open;

  // Stall state for stability checks
  logic ar_stall, aw_stall, w_stall;
  logic [52:0] ar_hold, aw_hold;
  logic [72:0] w_hold;
  wire [52:0] ar_payload = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot};
  wire [52:0] aw_payload = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot};

  // Edges since reset release
  int release_edges = 3;
  int edges_high;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("AXI at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_tb_axi_mem: ERROR %s", cycle, text);
  endfunction

  function automatic bit chance();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (rng % 100) < ready_pct;
  endfunction

  function automatic bit hits(ref range_t ranges[$], input logic [31:0] addr);
    foreach (ranges[i]) begin
      if (addr < ranges[i].hi && addr + 8 > ranges[i].lo) return 1;
    end
    return 0;
  endfunction

  // Flag a read that overlaps a write burst still waiting for its response.
  // The memory commits a burst at its last beat, so such a read would return
  // new data here but may return old data in the SoC.
  function automatic void check_read_order(input logic [31:0] addr, input logic [7:0] len);
    logic [32:0] rd_lo, rd_hi, wr_lo, wr_hi;
    rd_lo = {1'b0, addr};
    rd_hi = rd_lo + ((33'(len) + 1) << 3);
    foreach (aw_q[i]) begin
      wr_lo = {1'b0, aw_q[i].addr};
      wr_hi = wr_lo + ((33'(aw_q[i].len) + 1) << 3);
      if (rd_lo < wr_hi && wr_lo < rd_hi)
        report($sformatf("read at %08h len %0d overlaps write at %08h awaiting its data",
                         addr, len, aw_q[i].addr));
    end
    foreach (b_q[i]) begin
      wr_lo = {1'b0, b_q[i].addr};
      wr_hi = wr_lo + ((33'(b_q[i].len) + 1) << 3);
      if (rd_lo < wr_hi && wr_lo < rd_hi)
        report($sformatf("read at %08h len %0d overlaps write at %08h awaiting its response",
                         addr, len, b_q[i].addr));
    end
  endfunction

  // Return a fixed pattern for memory the case never set, so stray reads are repeatable
  function automatic logic [63:0] peek(input logic [28:0] word);
    if (mem.exists(word)) return mem[word];
    return {16'hDEAD, 19'd0, word};
  endfunction

  function automatic void configure(input int cycles, input int percent, input int seed);
    latency = cycles < 1 ? 1 : cycles;
    ready_pct = percent < 1 ? 1 : (percent > 100 ? 100 : percent);
    rng = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  function automatic void add_rd_err(input logic [31:0] lo, input logic [31:0] hi);
    rd_err.push_back('{lo, hi});
  endfunction

  function automatic void add_wr_err(input logic [31:0] lo, input logic [31:0] hi);
    wr_err.push_back('{lo, hi});
  endfunction

  // Fail every beat of the next burst that starts at an address
  function automatic void add_rd_err_burst(input logic [31:0] addr);
    rd_err_burst.push_back(addr);
  endfunction

  function automatic void add_wr_err_burst(input logic [31:0] addr, input logic [1:0] resp);
    wr_err_burst.push_back(addr);
    wr_err_resp.push_back(resp);
  endfunction

  // Take a burst address off a list, giving whether it was there
  function automatic bit take(ref logic [31:0] addrs[$], input logic [31:0] addr);
    foreach (addrs[i]) begin
      if (addrs[i] == addr) begin
        addrs.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // Take a write burst address off its list, giving the response it gets, or OKAY
  function automatic logic [1:0] take_write(input logic [31:0] addr);
    logic [1:0] resp;
    foreach (wr_err_burst[i]) begin
      if (wr_err_burst[i] == addr) begin
        resp = wr_err_resp[i];
        wr_err_burst.delete(i);
        wr_err_resp.delete(i);
        return resp;
      end
    end
    return RespOkay;
  endfunction

  // Give each write response a fixed number of cycles after the burst's last beat, or with 0
  // the read latency after its address
  function automatic void set_write_delay(input int cycles);
    write_delay = cycles;
  endfunction

  function automatic void clear_err();
    rd_err.delete();
    wr_err.delete();
    rd_err_burst.delete();
    wr_err_burst.delete();
    wr_err_resp.delete();
  endfunction

  // Load a $readmemh-style image of 64-bit words
  function automatic int load_image(input string path);
    int fd;
    int words = 0;
    logic [28:0] word = 0;
    string line;
    logic [63:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open image %s", path));
      return -1;
    end
    forever begin
      int code;
      string token;
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", token) != 1) continue;
      if (token.substr(0, 0) == "#" || token.substr(0, 1) == "//") continue;
      if (token.substr(0, 0) == "@") begin
        code = $sscanf(token.substr(1, token.len() - 1), "%h", value);
        word = value[28:0];
      end else begin
        code = $sscanf(token, "%h", value);
        mem[word] = value;
        word++;
        words++;
      end
    end
    $fclose(fd);
    return words;
  endfunction

  // Write every word the block has written, in the image format
  function automatic int dump(input string path);
    int fd;
    int words = 0;
    logic [28:0] previous = 0;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      report($sformatf("cannot open dump %s", path));
      return -1;
    end
    foreach (block_written[word]) begin
      if (words == 0 || word != previous + 1) $fdisplay(fd, "@%0h", word);
      $fdisplay(fd, "%016h", mem[word]);
      previous = word;
      words++;
    end
    $fclose(fd);
    return words;
  endfunction

  function automatic string outstanding();
    return $sformatf(
        "%0d read bursts (%0d beats), %0d write bursts, %0d unpaired W beats",
        ar_q.size(),
        read_beats_open,
        writes_open,
        w_q.size()
    );
  endfunction

  function automatic logic [63:0] read_word(input logic [31:0] addr);
    return peek(addr[31:3]);
  endfunction

  // Give the cycle of the OKAY response to the last write of a word, or -1 while it has none
  function automatic longint answered_at(input logic [28:0] word);
    return answered.exists(word) ? answered[word] : -1;
  endfunction

  // Check one address request against the master rules
  function automatic void check_request(
      input string channel, input logic [3:0] id, input logic [31:0] addr, input logic [7:0] len,
      input logic [2:0] size, input logic [1:0] burst, input logic lock, input logic [3:0] cache,
      input logic [2:0] prot);
    if (id != 0) report($sformatf("%s id %0h is not 0", channel, id));
    if (burst != 2'b01) report($sformatf("%s burst %0d is not INCR", channel, burst));
    if (size != 3'd3) report($sformatf("%s size %0d is not 3", channel, size));
    if (len > 8'd15) report($sformatf("%s len %0d above 15", channel, len));
    if (addr[2:0] != 0) report($sformatf("%s address %08h not 8-byte aligned", channel, addr));
    if ({1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd8 > 13'h1000)
      report($sformatf("%s burst at %08h len %0d crosses 4 KiB", channel, addr, len));
    if (lock != 0) report($sformatf("%s lock is set", channel));
    if (cache != 4'b0010) report($sformatf("%s cache %b is not 0010", channel, cache));
    if (prot != 0) report($sformatf("%s prot %b is not 0", channel, prot));
  endfunction

  // Radar DSP port, outside the block's reset
  always @(posedge clk) begin
    if (dsp_valid) mem[dsp_addr[31:3]] = dsp_data;
  end

  initial void'($value$plusargs("reset_release_edges=%d", release_edges));

  // Drop every outstanding transaction on reset, as the interconnect port does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      b_resp_q.delete();
      read_beat = 0;
      read_beats_open = 0;
      writes_open = 0;
      ar_stall <= 0;
      aw_stall <= 0;
      w_stall <= 0;
      edges_high <= 0;
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      rid <= 0;
      rdata <= 0;
      rresp <= 0;
      rlast <= 0;
      bid <= 0;
      bresp <= 0;
    end else begin
      if (edges_high < release_edges) edges_high <= edges_high + 1;

      // Check master signal levels
      if (edges_high >= release_edges && !bready) report("BREADY low outside reset");
      if (rvalid && !rready) report("RREADY low while RVALID is high");

      // Check payload stability under backpressure
      if (ar_stall && (!arvalid || ar_hold != ar_payload))
        report("AR dropped or changed before ARREADY");
      if (aw_stall && (!awvalid || aw_hold != aw_payload))
        report("AW dropped or changed before AWREADY");
      if (w_stall && (!wvalid || w_hold != {wdata, wstrb, wlast}))
        report("W dropped or changed before WREADY");
      ar_stall <= arvalid && !arready;
      aw_stall <= awvalid && !awready;
      w_stall  <= wvalid && !wready;
      ar_hold  <= ar_payload;
      aw_hold  <= aw_payload;
      w_hold   <= {wdata, wstrb, wlast};

      // Accept read address
      if (arvalid && arready) begin
        check_request("AR", arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot);
        check_read_order(araddr, arlen);
        ar_q.push_back('{araddr, arlen, arid, cycle + latency, take(rd_err_burst, araddr),
                         RespSlverr});
        read_beats_open += arlen + 1;
        if (ar_q.size() > MaxReadBursts)
          report($sformatf("%0d read bursts outstanding", ar_q.size()));
        if (read_beats_open > MaxReadBeats)
          report($sformatf("%0d read beats outstanding", read_beats_open));
      end

      // Retire read beat
      if (rvalid && rready) begin
        read_beat++;
        read_beats_open--;
        if (read_beat > ar_q[0].len) begin
          void'(ar_q.pop_front());
          read_beat = 0;
        end
      end

      // Present next read beat
      if (!(rvalid && !rready)) begin
        if (ar_q.size() != 0 && ar_q[0].due <= cycle + 1 && chance()) begin
          logic [31:0] beat_addr;
          beat_addr = ar_q[0].addr + 32'(read_beat) * 8;
          rvalid <= 1;
          rid <= ar_q[0].id;
          rdata <= peek(beat_addr[31:3]);
          rresp <= (ar_q[0].fail || hits(rd_err, beat_addr)) ? RespSlverr : RespOkay;
          rlast <= (read_beat == int'(ar_q[0].len));
        end else begin
          rvalid <= 0;
        end
      end

      // Accept write address and data
      if (awvalid && awready) begin
        logic [1:0] fail_resp;
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot);
        fail_resp = take_write(awaddr);
        aw_q.push_back('{awaddr, awlen, awid, cycle + latency, fail_resp != RespOkay, fail_resp});
        writes_open++;
        if (writes_open > MaxWriteBursts)
          report($sformatf("%0d write bursts outstanding", writes_open));
      end
      if (wvalid && wready) begin
        if (wstrb != 8'hFF) report($sformatf("WSTRB %02h is not FF", wstrb));
        w_q.push_back('{wdata, wstrb, wlast});
      end

      // Commit a burst once its address and every beat have arrived
      if (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].len)) begin
        burst_t head;
        logic [1:0] resp;
        head = aw_q.pop_front();
        resp = head.fail ? head.resp : RespOkay;
        for (int i = 0; i <= int'(head.len); i++) begin
          if (hits(wr_err, head.addr + 32'(i) * 8)) resp = RespSlverr;
        end
        for (int i = 0; i <= int'(head.len); i++) begin
          beat_t beat;
          logic [31:0] beat_addr;
          beat = w_q.pop_front();
          beat_addr = head.addr + 32'(i) * 8;
          if (beat.last != (i == int'(head.len)))
            report(
                $sformatf(
                "WLAST %0d on beat %0d of burst at %08h len %0d", beat.last, i, head.addr, head.len
                ));
          answered.delete(beat_addr[31:3]);
          if (!head.fail && !hits(wr_err, beat_addr)) begin
            mem[beat_addr[31:3]] = beat.data;
            block_written[beat_addr[31:3]] = 1;
          end
        end
        if (write_delay > 0) head.due = cycle + write_delay;
        else head.due = (head.due > cycle + 1) ? head.due : cycle + 1;
        b_q.push_back(head);
        b_resp_q.push_back(resp);
      end

      // Retire and present write responses, and note when each word got an OKAY
      if (bvalid && bready) begin
        if (b_resp_q[0] == RespOkay) begin
          for (int i = 0; i <= int'(b_q[0].len); i++) answered[b_q[0].addr[31:3] + 29'(i)] = cycle;
        end
        void'(b_q.pop_front());
        void'(b_resp_q.pop_front());
        writes_open--;
      end
      if (!(bvalid && !bready)) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle + 1 && chance()) begin
          bvalid <= 1;
          bid <= b_q[0].id;
          bresp <= b_resp_q[0];
        end else begin
          bvalid <= 0;
        end
      end

      // Draw ready levels for the next cycle
      arready <= chance();
      awready <= chance();
      wready  <= chance();
    end
  end

endmodule
