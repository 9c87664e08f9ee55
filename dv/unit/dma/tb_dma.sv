// DMA unit testbench

module tb_dma;

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LATENCY = 40;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int QUEUE_DEPTH = 4;
  localparam int READ_DELAY = 2;
  localparam int STATUS_STORES_AHEAD = 17;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Command side
  logic                                    cmd_rd_valid = 1'b0;
  logic [                      RCMD_W-1:0] cmd_rd_cmd = '0;
  logic                                    dma_rd_ready;
  logic                                    cmd_wr_valid = 1'b0;
  logic [                      WCMD_W-1:0] cmd_wr_cmd = '0;
  logic                                    dma_wr_ready;
  logic                                    cmd_st_valid;
  logic [                      WCMD_W-1:0] cmd_st_cmd;
  logic                                    dma_st_ready;
  logic                                    dma_desc_valid;
  logic [                           255:0] dma_desc_data;
  logic                                    dma_rd_err;
  logic [                             3:0] dma_rd_err_tag;
  logic                                    dma_wr_done;
  logic                                    dma_wr_done_err;
  logic [                             3:0] dma_wr_done_tag;
  logic                                    dma_wr_done_status;
  logic                                    cmd_flush = 1'b0;
  logic                                    cmd_clear = 1'b0;
  logic                                    dma_idle;

  // Tokens
  logic [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  logic [              SPAD_ACT_SLOTS-1:0] tok_act_full;
  logic [  SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  logic [              SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  logic [              SPAD_ACT_SLOTS-1:0] dma_act_fill;
  logic [              SPAD_ACT_SLOTS-1:0] dma_act_row;
  logic [              SPAD_ACT_SLOTS-1:0] dma_act_release;
  logic [              SPAD_WGT_SLOTS-1:0] dma_wgt_fill;

  // Scratchpad ports
  logic                                    dma_act_wr_valid;
  logic [                             2:0] dma_act_wr_bank;
  logic [                 SPAD_ACT_AW-1:0] dma_act_wr_addr;
  logic [                            63:0] dma_act_wr_data;
  logic                                    spad_dma_act_wr_ready;
  logic [              SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  logic                                    dma_wgt_wr_valid;
  logic [                             1:0] dma_wgt_wr_bank;
  logic [                 SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  logic [                            63:0] dma_wgt_wr_data;
  logic                                    spad_dma_wgt_wr_ready;
  logic [              SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  logic                                    dma_act_rd_valid;
  logic [                             2:0] dma_act_rd_bank;
  logic [                 SPAD_ACT_AW-1:0] dma_act_rd_addr;
  logic                                    spad_dma_rd_ready;
  logic                                    spad_dma_rd_data_valid;
  logic [                            63:0] spad_dma_rd_data;

  // AXI
  logic [                             3:0] awid;
  logic [                            31:0] awaddr;
  logic [                             7:0] awlen;
  logic [                             2:0] awsize;
  logic [                             1:0] awburst;
  logic                                    awlock;
  logic [                             3:0] awcache;
  logic [                             2:0] awprot;
  logic                                    awvalid;
  logic                                    awready;
  logic [                            63:0] wdata;
  logic [                             7:0] wstrb;
  logic                                    wlast;
  logic                                    wvalid;
  logic                                    wready;
  logic [                             3:0] bid;
  logic [                             1:0] bresp;
  logic                                    bvalid;
  logic                                    bready;
  logic [                             3:0] arid;
  logic [                            31:0] araddr;
  logic [                             7:0] arlen;
  logic [                             2:0] arsize;
  logic [                             1:0] arburst;
  logic                                    arlock;
  logic [                             3:0] arcache;
  logic [                             2:0] arprot;
  logic                                    arvalid;
  logic                                    arready;
  logic [                             3:0] rid;
  logic [                            63:0] rdata;
  logic [                             1:0] rresp;
  logic                                    rlast;
  logic                                    rvalid;
  logic                                    rready;

  wf_dma u_dma (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_rd_valid          (cmd_rd_valid),
      .cmd_rd_cmd            (cmd_rd_cmd),
      .dma_rd_ready          (dma_rd_ready),
      .cmd_wr_valid          (cmd_wr_valid),
      .cmd_wr_cmd            (cmd_wr_cmd),
      .dma_wr_ready          (dma_wr_ready),
      .cmd_st_valid          (cmd_st_valid),
      .cmd_st_cmd            (cmd_st_cmd),
      .dma_st_ready          (dma_st_ready),
      .dma_desc_valid        (dma_desc_valid),
      .dma_desc_data         (dma_desc_data),
      .dma_rd_err            (dma_rd_err),
      .dma_rd_err_tag        (dma_rd_err_tag),
      .dma_wr_done           (dma_wr_done),
      .dma_wr_done_err       (dma_wr_done_err),
      .dma_wr_done_tag       (dma_wr_done_tag),
      .dma_wr_done_status    (dma_wr_done_status),
      .cmd_flush             (cmd_flush),
      .cmd_clear             (cmd_clear),
      .dma_idle              (dma_idle),
      .tok_act_use           (tok_act_use),
      .tok_act_full          (tok_act_full),
      .tok_out_rows          (tok_out_rows),
      .tok_wgt_full          (tok_wgt_full),
      .dma_act_fill          (dma_act_fill),
      .dma_act_row           (dma_act_row),
      .dma_act_release       (dma_act_release),
      .dma_wgt_fill          (dma_wgt_fill),
      .dma_act_wr_valid      (dma_act_wr_valid),
      .dma_act_wr_bank       (dma_act_wr_bank),
      .dma_act_wr_addr       (dma_act_wr_addr),
      .dma_act_wr_data       (dma_act_wr_data),
      .spad_dma_act_wr_ready (spad_dma_act_wr_ready),
      .spad_dma_act_wr_done  (spad_dma_act_wr_done),
      .dma_wgt_wr_valid      (dma_wgt_wr_valid),
      .dma_wgt_wr_bank       (dma_wgt_wr_bank),
      .dma_wgt_wr_addr       (dma_wgt_wr_addr),
      .dma_wgt_wr_data       (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready (spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done  (spad_dma_wgt_wr_done),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (dma_act_rd_bank),
      .dma_act_rd_addr       (dma_act_rd_addr),
      .spad_dma_rd_ready     (spad_dma_rd_ready),
      .spad_dma_rd_data_valid(spad_dma_rd_data_valid),
      .spad_dma_rd_data      (spad_dma_rd_data),
      .awid                  (awid),
      .awaddr                (awaddr),
      .awlen                 (awlen),
      .awsize                (awsize),
      .awburst               (awburst),
      .awlock                (awlock),
      .awcache               (awcache),
      .awprot                (awprot),
      .awvalid               (awvalid),
      .awready               (awready),
      .wdata                 (wdata),
      .wstrb                 (wstrb),
      .wlast                 (wlast),
      .wvalid                (wvalid),
      .wready                (wready),
      .bid                   (bid),
      .bresp                 (bresp),
      .bvalid                (bvalid),
      .bready                (bready),
      .arid                  (arid),
      .araddr                (araddr),
      .arlen                 (arlen),
      .arsize                (arsize),
      .arburst               (arburst),
      .arlock                (arlock),
      .arcache               (arcache),
      .arprot                (arprot),
      .arvalid               (arvalid),
      .arready               (arready),
      .rid                   (rid),
      .rdata                 (rdata),
      .rresp                 (rresp),
      .rlast                 (rlast),
      .rvalid                (rvalid),
      .rready                (rready)
  );

  // Stop on the first mismatch
  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $finish;
  endtask

  initial begin
    #(WATCHDOG_CYCLES * 10);
    fail("watchdog expired");
  end

  // Random knobs, in percent
  int axi_stall_pct = 20;
  int spad_wr_stall_pct = 30;
  int spad_drain_pct = 60;
  int spad_rd_refuse_pct = 50;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // SoC memory, word addressed, with a pattern where nothing was written
  logic [63:0] mem[int unsigned];

  function automatic logic [63:0] mem_read(int unsigned addr);
    int unsigned word = addr >> 3;
    if (mem.exists(word)) return mem[word];
    return {addr ^ 32'h5a5a_0000, addr * 32'h9e37_79b1};
  endfunction

  // Error ranges as [low, high) byte addresses
  int unsigned err_lo[$];
  int unsigned err_hi[$];

  function automatic bit is_err(int unsigned addr);
    foreach (err_lo[i]) if (addr >= err_lo[i] && addr < err_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Expected traffic
  typedef struct {
    bit          wgt;
    int          bank;
    int          addr;
    logic [63:0] data;
  } spad_word_t;

  typedef struct {
    int unsigned addr;
    logic [63:0] data;
  } soc_word_t;

  typedef struct {
    int tag;
    bit err;
    bit tile;
  } done_t;

  typedef struct {
    int unsigned  addr;
    logic [255:0] data;
    int           tag;
    bit           err;
    longint       taken;
    int           stores_before;
  } status_t;

  spad_word_t         exp_spad              [ $];
  soc_word_t          exp_soc               [ $];
  done_t              exp_done              [ $];
  status_t            exp_status            [ $];
  done_t              exp_st_done           [ $];
  logic       [255:0] exp_desc              [ $];
  spad_word_t         fill_words            [ 4] [$];
  spad_word_t         wfill_words           [ 2] [$];
  int                 fill_counts           [ 4] [$];
  spad_word_t         row_words             [ 4] [$];
  int                 row_lens              [ 4] [$];
  int                 rows_landed = 0;
  int                 wfill_counts          [ 2] [$];
  bit                 checking = 1'b1;

  // Observations
  int                 act_fills             [ 4];
  int                 wgt_fills             [ 2];
  int                 act_releases          [ 4];
  int                 rd_err_seen           [16];
  int                 stores_done_model = 0;
  int                 desc_count = 0;
  int                 done_count = 0;
  int                 max_rd_outst = 0;
  int                 max_wr_outst = 0;
  longint             last_done_cycle = 0;

  // AXI read slave
  typedef struct {
    int unsigned addr;
    int          beats;
    longint      due;
  } burst_t;

  burst_t ar_q         [$];
  int     r_beat = 0;
  int     rd_outst = 0;
  longint r_beats = 0;
  longint r_first = 0;
  longint r_last = 0;
  longint ar_log_cycle [int unsigned];
  longint rd_err_at = -1;

  assign rid = 4'd0;
  assign bid = 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= 2'b00;
      rdata   <= '0;
    end else begin
      if (arvalid && arready) begin
        ar_q.push_back('{araddr, int'(arlen) + 1, cycle + LATENCY});
        if (!ar_log_cycle.exists(araddr)) ar_log_cycle[araddr] = cycle;
        rd_outst++;
        if (rd_outst > max_rd_outst) max_rd_outst = rd_outst;
      end
      if (rvalid && rready) begin
        if (rresp != 2'b00 && rd_err_at < 0) rd_err_at = cycle;
        r_beats++;
        if (r_first == 0) r_first = cycle;
        r_last = cycle;
        if (rlast) begin
          void'(ar_q.pop_front());
          r_beat = 0;
          rd_outst--;
        end else begin
          r_beat++;
        end
      end
      arready <= !chance(axi_stall_pct);
      if (!rvalid || rready) begin
        if (ar_q.size() > 0 && ar_q[0].due <= cycle && !chance(axi_stall_pct)) begin
          rvalid <= 1'b1;
          rdata  <= mem_read(ar_q[0].addr + 8 * r_beat);
          rresp  <= is_err(ar_q[0].addr + 8 * r_beat) ? 2'b10 : 2'b00;
          rlast  <= (r_beat == ar_q[0].beats - 1);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // AXI write slave
  typedef struct {
    int unsigned addr;
    int          beats;
    int          got;
    bit          err;
  } wburst_t;

  typedef struct {
    bit     err;
    longint due;
  } bresp_t;

  wburst_t aw_q         [$];
  int      aw_status    [$];
  int      stores_addressed = 0;
  int      max_stores_ahead = 0;
  int      status_written = 0;
  int      status_addressed = 0;
  bresp_t  b_q          [$];
  int      wr_outst = 0;
  bit      aw_hold = 1'b0;
  bit      w_hold = 1'b0;
  bit      b_hold = 1'b0;
  longint  wr_err_at = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
    end else begin
      if (awvalid && awready) begin
        automatic int k = -1;
        for (int j = status_addressed - status_written; j < exp_status.size(); j++)
          if (k < 0 && exp_status[j].addr == awaddr) k = j;
        if (checking && k >= 0) begin
          // A status record is one 4-beat burst, ahead of stores generated after it was taken
          if (awlen != 8'd3) fail($sformatf("status burst of %0d beats", int'(awlen) + 1));
          if (exp_status[k].taken < 0) fail("status record addressed before it was taken");
          if (stores_addressed - exp_status[k].stores_before > max_stores_ahead)
            max_stores_ahead = stores_addressed - exp_status[k].stores_before;
          if (stores_addressed - exp_status[k].stores_before > STATUS_STORES_AHEAD)
            fail($sformatf("%0d store bursts addressed ahead of a status record",
                           stores_addressed - exp_status[k].stores_before));
          if (k != status_addressed - status_written) fail("status records out of order");
          status_addressed++;
          aw_status.push_back(k);
        end else begin
          aw_status.push_back(-1);
          stores_addressed++;
        end
        aw_q.push_back('{awaddr, int'(awlen) + 1, 0, 1'b0});
        wr_outst++;
        if (wr_outst > max_wr_outst) max_wr_outst = wr_outst;
      end
      if (wvalid && wready) begin
        int unsigned addr;
        int          i;
        i = -1;
        foreach (aw_q[k]) if (i < 0 && aw_q[k].got < aw_q[k].beats) i = k;
        if (i < 0) fail("W beat with no address");
        addr = aw_q[i].addr + 8 * aw_q[i].got;
        if (wlast != (aw_q[i].got == aw_q[i].beats - 1)) fail("WLAST misplaced");
        if (checking && aw_status[i] >= 0) begin
          automatic int beat = aw_q[i].got;
          if (wdata != exp_status[0].data[beat*64+:64])
            fail($sformatf("status word %0d at %h is %h, expected %h", beat, addr, wdata,
                           exp_status[0].data[beat*64+:64]));
          if (beat == 3) begin
            exp_st_done.push_back('{exp_status[0].tag, exp_status[0].err, 1'b0});
            void'(exp_status.pop_front());
            status_written++;
          end
        end else if (checking) begin
          if (exp_soc.size() == 0) fail($sformatf("unexpected store to %h", addr));
          if (exp_soc[0].addr != addr || exp_soc[0].data != wdata)
            fail($sformatf(
                 "store %h=%h, expected %h=%h", addr, wdata, exp_soc[0].addr, exp_soc[0].data));
          void'(exp_soc.pop_front());
        end
        mem[addr>>3] = wdata;
        if (is_err(addr)) aw_q[i].err = 1'b1;
        aw_q[i].got++;
        if (aw_q[i].got == aw_q[i].beats) b_q.push_back('{aw_q[i].err, cycle + LATENCY});
      end
      awready <= !chance(axi_stall_pct) && !aw_hold;
      wready  <= !chance(axi_stall_pct) && !w_hold;
      if (bvalid && bready) begin
        if (bresp != 2'b00 && wr_err_at < 0) wr_err_at = cycle;
        void'(b_q.pop_front());
        void'(aw_q.pop_front());
        void'(aw_status.pop_front());
        wr_outst--;
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && !b_hold && !chance(axi_stall_pct)) begin
          bvalid <= 1'b1;
          bresp  <= b_q[0].err ? 2'b10 : 2'b00;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // Log every address as it is first presented
  typedef struct {
    int unsigned addr;
    longint      cycle;
  } raise_t;

  raise_t ar_raised[$];
  raise_t aw_raised[$];
  bit     ar_seen = 1'b0;
  bit     aw_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && arvalid && !ar_seen) ar_raised.push_back('{araddr, cycle});
    if (rst_n && awvalid && !aw_seen) aw_raised.push_back('{awaddr, cycle});
    ar_seen <= arvalid;
    aw_seen <= awvalid;
  end

  // Fail on an address in [lo, hi) first presented after the given cycle
  task automatic check_none_after(raise_t log[$], longint after, int unsigned lo, int unsigned hi,
                                  string what);
    foreach (log[i])
      if (log[i].cycle > after && log[i].addr >= lo && log[i].addr < hi)
        fail($sformatf("%s address %h raised in cycle %0d, after the error in cycle %0d", what,
                       log[i].addr, log[i].cycle, after));
  endtask

  function automatic int count_raised(raise_t log[$], int unsigned lo, int unsigned hi);
    int count = 0;
    foreach (log[i]) if (log[i].addr >= lo && log[i].addr < hi) count++;
    return count;
  endfunction

  // Scratchpad model
  logic       [63:0] act_mem       [         8] [ 768];
  logic       [63:0] wgt_mem       [         4] [1024];
  spad_word_t        act_q         [         8] [   $];
  spad_word_t        wgt_q         [         4] [   $];
  int                act_level     [         8];
  int                wgt_level     [         4];
  bit                act_take;
  bit                wgt_take;
  logic       [63:0] rd_pipe_data  [READ_DELAY];
  bit                rd_pipe_valid [READ_DELAY];
  int                act_reads = 0;
  longint            rd_first = 0;
  longint            rd_last = 0;

  assign spad_dma_act_wr_ready = act_take && (act_level[dma_act_wr_bank] < QUEUE_DEPTH);
  assign spad_dma_wgt_wr_ready = wgt_take && (wgt_level[dma_wgt_wr_bank] < QUEUE_DEPTH);
  assign spad_dma_rd_data_valid = rd_pipe_valid[READ_DELAY-1];
  assign spad_dma_rd_data = rd_pipe_data[READ_DELAY-1];

  task automatic check_push(spad_word_t word);
    if (!checking) return;
    if (exp_spad.size() == 0)
      fail($sformatf(
           "unexpected scratchpad write wgt=%0d bank %0d addr %0d", word.wgt, word.bank, word.addr
           ));
    if (exp_spad[0].wgt != word.wgt || exp_spad[0].bank != word.bank ||
        exp_spad[0].addr != word.addr || exp_spad[0].data !== word.data)
      fail($sformatf(
           "scratchpad write wgt=%0d bank %0d addr %0d data %h, expected %0d %0d %0d %h",
           word.wgt,
           word.bank,
           word.addr,
           word.data,
           exp_spad[0].wgt,
           exp_spad[0].bank,
           exp_spad[0].addr,
           exp_spad[0].data
           ));
    void'(exp_spad.pop_front());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      spad_dma_act_wr_done <= '0;
      spad_dma_wgt_wr_done <= '0;
      spad_dma_rd_ready    <= 1'b0;
      act_take             <= 1'b0;
      wgt_take             <= 1'b0;
      for (int i = 0; i < READ_DELAY; i++) rd_pipe_valid[i] <= 1'b0;
    end else begin
      // Accept writes into the bank queues
      if (dma_act_wr_valid && spad_dma_act_wr_ready) begin
        spad_word_t word;
        word = '{1'b0, int'(dma_act_wr_bank), int'(dma_act_wr_addr), dma_act_wr_data};
        check_push(word);
        act_q[dma_act_wr_bank].push_back(word);
      end
      if (dma_wgt_wr_valid && spad_dma_wgt_wr_ready) begin
        spad_word_t word;
        word = '{1'b1, int'(dma_wgt_wr_bank), int'(dma_wgt_wr_addr), dma_wgt_wr_data};
        check_push(word);
        wgt_q[dma_wgt_wr_bank].push_back(word);
      end

      // Drain one write per bank when the bank is free
      for (int b = 0; b < 8; b++) begin
        bit drain;
        drain = act_q[b].size() > 0 && chance(spad_drain_pct);
        spad_dma_act_wr_done[b] <= drain;
        if (drain) begin
          act_mem[b][act_q[b][0].addr] = act_q[b][0].data;
          void'(act_q[b].pop_front());
        end
        act_level[b] = act_q[b].size();
      end
      for (int b = 0; b < 4; b++) begin
        bit drain;
        drain = wgt_q[b].size() > 0 && chance(spad_drain_pct);
        spad_dma_wgt_wr_done[b] <= drain;
        if (drain) begin
          wgt_mem[b][wgt_q[b][0].addr] = wgt_q[b][0].data;
          void'(wgt_q[b].pop_front());
        end
        wgt_level[b] = wgt_q[b].size();
      end
      act_take <= !chance(spad_wr_stall_pct);
      wgt_take <= !chance(spad_wr_stall_pct);

      // Serve reads in order after a fixed delay
      for (int i = READ_DELAY - 1; i > 0; i--) begin
        rd_pipe_valid[i] <= rd_pipe_valid[i-1];
        rd_pipe_data[i]  <= rd_pipe_data[i-1];
      end
      rd_pipe_valid[0] <= dma_act_rd_valid && spad_dma_rd_ready;
      if (dma_act_rd_valid && spad_dma_rd_ready && pace_on) begin
        automatic int row = (int'(dma_act_rd_addr) - pace_slot * 192) / pace_rw;
        if (!act_full[pace_slot] && row >= out_rows[pace_slot])
          fail($sformatf("store read row %0d with %0d rows completed", row, out_rows[pace_slot]));
        pace_reads++;
      end
      if (dma_act_rd_valid && spad_dma_rd_ready) begin
        rd_pipe_data[0] <= act_mem[dma_act_rd_bank][dma_act_rd_addr];
        act_reads++;
        if (rd_first == 0) rd_first = cycle;
        rd_last = cycle;
      end
      spad_dma_rd_ready <= !chance(spad_rd_refuse_pct);
    end
  end

  // Token model and pulse checks
  logic [2:0] use_cnt    [4];
  bit         act_full   [4];
  bit         wgt_full   [2];
  bit         act_consume[4];
  bit         wgt_consume[2];
  bit         own_req    [4];
  bit         own_full   [4];
  logic [2:0] own_use    [4];
  int         out_rows   [4];

  // Stored-row pacing of one store under test
  bit         pace_on = 1'b0;
  int         pace_slot;
  int         pace_rw;
  int         pace_reads = 0;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      tok_act_use[s*3+:3] = use_cnt[s];
      tok_act_full[s]     = act_full[s];
      tok_out_rows[s*SPAD_ROWS_W+:SPAD_ROWS_W] = SPAD_ROWS_W'(out_rows[s]);
    end
    for (int s = 0; s < 2; s++) tok_wgt_full[s] = wgt_full[s];
  end

  task automatic check_fill(bit wgt, int slot);
    spad_word_t word;
    int         count;
    if (!checking) return;
    if (wgt) begin
      if (wfill_counts[slot].size() == 0)
        fail($sformatf("unexpected fill of weight slot %0d", slot));
      count = wfill_counts[slot].pop_front();
      repeat (count) begin
        word = wfill_words[slot].pop_front();
        if (wgt_mem[word.bank][word.addr] !== word.data)
          fail($sformatf(
               "weight slot %0d bank %0d addr %0d not written at fill", slot, word.bank, word.addr
               ));
      end
    end else begin
      if (fill_counts[slot].size() == 0) fail($sformatf("unexpected fill of act slot %0d", slot));
      count = fill_counts[slot].pop_front();
      repeat (count) begin
        word = fill_words[slot].pop_front();
        if (act_mem[word.bank][word.addr] !== word.data)
          fail($sformatf(
               "act slot %0d bank %0d addr %0d not written at fill", slot, word.bank, word.addr));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || cmd_clear) begin
      for (int s = 0; s < 4; s++) begin
        use_cnt[s]  <= 3'd0;
        act_full[s] <= 1'b0;
        out_rows[s] <= 0;
      end
      for (int s = 0; s < 2; s++) wgt_full[s] <= 1'b0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        // Every word of a landed row is in the banks, rows in load order
        if (dma_act_row[s] && checking) begin
          if (row_lens[s].size() == 0 || row_lens[s][0] < 0)
            fail($sformatf("unexpected landed row in slot %0d", s));
          else begin
            repeat (row_lens[s].pop_front()) begin
              automatic spad_word_t word = row_words[s].pop_front();
              if (act_mem[word.bank][word.addr] !== word.data)
                fail($sformatf("slot %0d row landed before bank %0d addr %0d was written", s,
                               word.bank, word.addr));
            end
            rows_landed++;
          end
        end
        if (dma_act_fill[s] && checking && row_lens[s].size() > 0) begin
          if (row_lens[s][0] >= 0) fail($sformatf("slot %0d filled before its last row landed", s));
          else void'(row_lens[s].pop_front());
        end
        if (dma_act_fill[s]) begin
          if (act_full[s]) fail($sformatf("fill of full act slot %0d", s));
          check_fill(1'b0, s);
          act_full[s] <= 1'b1;
          act_fills[s]++;
        end
        if (dma_act_release[s]) begin
          if (!act_full[s]) fail($sformatf("release of empty act slot %0d", s));
          act_full[s] <= 1'b0;
          out_rows[s] <= 0;
          use_cnt[s]  <= use_cnt[s] + 3'd1;
          act_releases[s]++;
        end
        if (act_consume[s]) begin
          act_full[s] <= 1'b0;
          use_cnt[s]  <= use_cnt[s] + 3'd1;
          act_consume[s] = 1'b0;
        end
        if (own_req[s]) begin
          act_full[s] <= own_full[s];
          use_cnt[s]  <= own_use[s];
          own_req[s] = 1'b0;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (dma_wgt_fill[s]) begin
          if (wgt_full[s]) fail($sformatf("fill of full weight slot %0d", s));
          check_fill(1'b1, s);
          wgt_full[s] <= 1'b1;
          wgt_fills[s]++;
        end
        if (wgt_consume[s]) begin
          wgt_full[s] <= 1'b0;
          wgt_consume[s] = 1'b0;
        end
      end
    end
  end

  // Descriptor, error and completion checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_desc_valid && checking) begin
        if (exp_desc.size() == 0) fail("unexpected descriptor");
        if (dma_desc_data != exp_desc[0]) fail("descriptor data mismatch");
        void'(exp_desc.pop_front());
        desc_count++;
      end
      if (dma_rd_err) rd_err_seen[dma_rd_err_tag]++;
      if (dma_wr_done && dma_wr_done_status) begin
        if (checking) begin
          if (exp_st_done.size() == 0) fail("unexpected status write done");
          if (dma_wr_done_tag != exp_st_done[0].tag[3:0] || dma_wr_done_err != exp_st_done[0].err)
            fail($sformatf(
                 "status done tag %0d err %0d, expected tag %0d err %0d",
                 dma_wr_done_tag,
                 dma_wr_done_err,
                 exp_st_done[0].tag,
                 exp_st_done[0].err
                 ));
          void'(exp_st_done.pop_front());
        end
        done_count++;
        last_done_cycle = cycle;
      end else if (dma_wr_done) begin
        if (checking) begin
          if (exp_done.size() == 0) fail("unexpected write done");
          if (dma_wr_done_tag != exp_done[0].tag[3:0] || dma_wr_done_err != exp_done[0].err)
            fail($sformatf(
                 "write done tag %0d err %0d, expected tag %0d err %0d",
                 dma_wr_done_tag,
                 dma_wr_done_err,
                 exp_done[0].tag,
                 exp_done[0].err
                 ));
          if (exp_done[0].tile) stores_done_model++;
          void'(exp_done.pop_front());
        end
        done_count++;
        last_done_cycle = cycle;
      end
    end
  end

  // Command builders
  function automatic logic [RCMD_W-1:0] rcmd(
      int kind, int tag, int unsigned addr, int slot, int ticket, int words, int rows, int pixels,
      int wpp, int pitch, int s2, int ng, int rw, int act16, int fence);
    logic [RCMD_W-1:0] c = '0;
    c[RCMD_KIND_LSB+:RCMD_KIND_W]     = kind[RCMD_KIND_W-1:0];
    c[RCMD_TAG_LSB+:RCMD_TAG_W]       = tag[RCMD_TAG_W-1:0];
    c[RCMD_ADDR_LSB+:RCMD_ADDR_W]     = addr;
    c[RCMD_SLOT_LSB+:RCMD_SLOT_W]     = slot[RCMD_SLOT_W-1:0];
    c[RCMD_TICKET_LSB+:RCMD_TICKET_W] = ticket[RCMD_TICKET_W-1:0];
    c[RCMD_WORDS_LSB+:RCMD_WORDS_W]   = words[RCMD_WORDS_W-1:0];
    c[RCMD_ROWS_LSB+:RCMD_ROWS_W]     = rows[RCMD_ROWS_W-1:0];
    c[RCMD_PIXELS_LSB+:RCMD_PIXELS_W] = pixels[RCMD_PIXELS_W-1:0];
    c[RCMD_WPP_LSB+:RCMD_WPP_W]       = wpp[RCMD_WPP_W-1:0];
    c[RCMD_PITCH_LSB+:RCMD_PITCH_W]   = pitch[RCMD_PITCH_W-1:0];
    c[RCMD_S2_LSB]                    = s2[0];
    c[RCMD_NG_LSB+:RCMD_NG_W]         = ng[RCMD_NG_W-1:0];
    c[RCMD_RW_LSB+:RCMD_RW_W]         = rw[RCMD_RW_W-1:0];
    c[RCMD_ACT16_LSB]                 = act16[0];
    c[RCMD_FENCE_LSB+:RCMD_FENCE_W]   = fence[RCMD_FENCE_W-1:0];
    return c;
  endfunction

  function automatic logic [WCMD_W-1:0] wcmd(int kind, int tag, int unsigned addr, int slot,
                                             int ticket, int rows, int pixels, int wpp, int pitch,
                                             int pix, int ng, int rw, logic [255:0] data);
    logic [WCMD_W-1:0] c = '0;
    c[WCMD_KIND_LSB+:WCMD_KIND_W]     = kind[WCMD_KIND_W-1:0];
    c[WCMD_TAG_LSB+:WCMD_TAG_W]       = tag[WCMD_TAG_W-1:0];
    c[WCMD_ADDR_LSB+:WCMD_ADDR_W]     = addr;
    c[WCMD_SLOT_LSB+:WCMD_SLOT_W]     = slot[WCMD_SLOT_W-1:0];
    c[WCMD_TICKET_LSB+:WCMD_TICKET_W] = ticket[WCMD_TICKET_W-1:0];
    c[WCMD_ROWS_LSB+:WCMD_ROWS_W]     = rows[WCMD_ROWS_W-1:0];
    c[WCMD_PIXELS_LSB+:WCMD_PIXELS_W] = pixels[WCMD_PIXELS_W-1:0];
    c[WCMD_WPP_LSB+:WCMD_WPP_W]       = wpp[WCMD_WPP_W-1:0];
    c[WCMD_PITCH_LSB+:WCMD_PITCH_W]   = pitch[WCMD_PITCH_W-1:0];
    c[WCMD_PIX_LSB+:WCMD_PIX_W]       = pix[WCMD_PIX_W-1:0];
    c[WCMD_NG_LSB+:WCMD_NG_W]         = ng[WCMD_NG_W-1:0];
    c[WCMD_RW_LSB+:WCMD_RW_W]         = rw[WCMD_RW_W-1:0];
    c[WCMD_DATA_LSB+:WCMD_DATA_W]     = data;
    return c;
  endfunction

  // Command channel drivers, changing inputs on the falling edge
  task automatic push_rd(logic [RCMD_W-1:0] c);
    @(negedge clk);
    cmd_rd_valid = 1'b1;
    cmd_rd_cmd   = c;
    while (!dma_rd_ready) @(negedge clk);
    @(negedge clk);
    cmd_rd_valid = 1'b0;
  endtask

  task automatic push_wr(logic [WCMD_W-1:0] c);
    @(negedge clk);
    cmd_wr_valid = 1'b1;
    cmd_wr_cmd   = c;
    while (!dma_wr_ready) @(negedge clk);
    @(negedge clk);
    cmd_wr_valid = 1'b0;
  endtask

  // Load expectations, written from the bank layout rules
  task automatic load_desc(int tag, int unsigned addr);
    logic [255:0] d;
    for (int i = 0; i < 4; i++) d[i*64+:64] = mem_read(addr + 8 * i);
    exp_desc.push_back(d);
    push_rd(rcmd(RCMD_DESC, tag, addr, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0));
  endtask

  task automatic load_wgt(int tag, int unsigned addr, int slot, int words);
    for (int i = 0; i < words; i++) begin
      spad_word_t word = '{1'b1, i % 4, slot * 512 + i / 4, mem_read(addr + 8 * i)};
      exp_spad.push_back(word);
      wfill_words[slot].push_back(word);
    end
    wfill_counts[slot].push_back(words);
    push_rd(rcmd(RCMD_WGT, tag, addr, slot, 0, words, 0, 0, 0, 0, 0, 0, 0, 0, 0));
  endtask

  task automatic load_act(int tag, int unsigned addr, int slot, int ticket, int rows, int pixels,
                          int wpp, int pitch, int s2, int fence);
    int ng = ((pixels + 8 * (s2 + 1) - 1) / (8 * (s2 + 1))) * (s2 + 1);
    int rw = wpp * ng;
    for (int r = 0; r < rows; r++)
      for (int x = 0; x < pixels; x++)
        for (int w = 0; w < wpp; w++) begin
          int cell_index = ((x >> (3 + s2)) << s2) | (x & s2);
          spad_word_t word = '{
              1'b0,
              ((x >> s2) + w) % 8,
              slot * 192 + r * rw + w * ng + cell_index,
              mem_read(addr + 8 * (r * pitch + x * wpp + w))
          };
          exp_spad.push_back(word);
          fill_words[slot].push_back(word);
          row_words[slot].push_back(word);
        end
    for (int r = 0; r < rows && pixels * wpp > 0; r++) row_lens[slot].push_back(pixels * wpp);
    row_lens[slot].push_back(-1);
    fill_counts[slot].push_back(rows * pixels * wpp);
    push_rd(rcmd(
            RCMD_ACT, tag, addr, slot, ticket, 0, rows, pixels, wpp, pitch, s2, ng, rw, 0, fence));
  endtask

  task automatic load_fc(int tag, int unsigned addr, int slot, int ticket, int words, int act16,
                         int fence);
    int wpc = act16 ? 4 : 2;
    for (int i = 0; i < words; i++) begin
      int k = i / wpc;
      int j = i % wpc;
      spad_word_t word = '{1'b0, k % 8, slot * 192 + (k / 8) * wpc + j, mem_read(addr + 8 * i)};
      exp_spad.push_back(word);
      fill_words[slot].push_back(word);
    end
    fill_counts[slot].push_back(words);
    push_rd(rcmd(RCMD_FCIN, tag, addr, slot, ticket, words, 0, 0, 0, 0, 0, 0, 0, act16, fence));
  endtask

  // Store expectations
  task automatic preload_slot(int slot);
    for (int b = 0; b < 8; b++)
      for (int a = 0; a < 192; a++) act_mem[b][slot*192+a] = {$urandom, $urandom};
  endtask

  task automatic store_tile(int tag, int unsigned addr, int slot, int ticket, int rows, int pixels,
                            int wpp, int pitch, int pix);
    int ng = (pixels + 7) / 8;
    int rw = wpp * ng;
    bit err = 1'b0;
    for (int r = 0; r < rows; r++)
      for (int x = 0; x < pixels; x++)
        for (int w = 0; w < wpp; w++) begin
          int unsigned soc = addr + 8 * (r * pitch + x * pix + w);
          exp_soc.push_back('{soc, act_mem[(x+w)%8][slot*192+r*rw+w*ng+(x>>3)]});
          if (is_err(soc)) err = 1'b1;
        end
    exp_done.push_back('{tag, err, 1'b1});
    push_wr(wcmd(WCMD_TILE, tag, addr, slot, ticket, rows, pixels, wpp, pitch, pix, ng, rw, '0));
  endtask

  function automatic logic [255:0] rand_record();
    logic [255:0] r;
    for (int i = 0; i < 8; i++) r[i*32+:32] = $urandom;
    return r;
  endfunction

  // Status records on their own channel, recording when the engine takes each one
  logic [WCMD_W-1:0] st_q[$];

  task automatic store_status(int tag, int unsigned addr, logic [255:0] data);
    bit err = 1'b0;
    for (int i = 0; i < 4; i++) if (is_err(addr + 8 * i)) err = 1'b1;
    exp_status.push_back('{addr, data, tag, err, -1, 0});
    st_q.push_back(wcmd(WCMD_STATUS, tag, addr, 0, 0, 0, 0, 0, 0, 0, 0, 0, data));
  endtask

  always @(posedge clk) begin
    if (cmd_st_valid && dma_st_ready) begin
      foreach (exp_status[j])
        if (exp_status[j].addr == cmd_st_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W] &&
            exp_status[j].taken < 0) begin
          exp_status[j].taken = cycle;
          exp_status[j].stores_before = stores_addressed;
        end
      void'(st_q.pop_front());
    end
    if (cmd_flush || cmd_clear) st_q.delete();
    cmd_st_valid <= (st_q.size() != 0) && !cmd_flush;
    if (st_q.size() != 0) cmd_st_cmd <= st_q[0];
  end

  // Wait helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_act_fill(int slot, int count);
    while (act_fills[slot] < count) @(posedge clk);
  endtask

  task automatic wait_wgt_fill(int slot, int count);
    while (wgt_fills[slot] < count) @(posedge clk);
  endtask

  task automatic consume_act(int slot);
    @(negedge clk);
    act_consume[slot] = 1'b1;
    @(negedge clk);
  endtask

  task automatic consume_wgt(int slot);
    @(negedge clk);
    wgt_consume[slot] = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_drained();
    while (exp_spad.size() > 0 || exp_soc.size() > 0 || exp_done.size() > 0 || exp_desc.size() > 0 ||
           exp_status.size() > 0 || exp_st_done.size() > 0)
      @(posedge clk);
    while (!dma_idle) @(posedge clk);
  endtask

  // Forget every expectation after a clear
  task automatic forget_expected();
    exp_spad.delete();
    exp_soc.delete();
    exp_done.delete();
    exp_desc.delete();
    exp_status.delete();
    exp_st_done.delete();
    for (int s = 0; s < 4; s++) begin
      fill_words[s].delete();
      fill_counts[s].delete();
      row_words[s].delete();
      row_lens[s].delete();
    end
    for (int s = 0; s < 2; s++) begin
      wfill_words[s].delete();
      wfill_counts[s].delete();
    end
    stores_done_model = 0;
    status_addressed  = status_written;
  endtask

  // Flush, wait for idle and clear, as the command processor ends an error
  task automatic flush_clear();
    longint start;
    @(negedge clk);
    cmd_flush = 1'b1;
    start = cycle;
    while (!dma_idle) begin
      if (cycle - start > 5000) fail("not idle after a flush");
      @(posedge clk);
    end
    wait_cycles(20);
    if (ar_q.size() != 0 || aw_q.size() != 0 || b_q.size() != 0 || rvalid || bvalid)
      fail("bursts left outstanding after the flush");
    @(negedge clk);
    cmd_clear = 1'b1;
    @(negedge clk);
    cmd_clear = 1'b0;
    cmd_flush = 1'b0;
    forget_expected();
    rd_err_at = -1;
    wr_err_at = -1;
    wait_cycles(5);
  endtask

  // Stand in for the post-processor filling a slot for a store
  task automatic own_slot(int slot, int ticket, bit full = 1'b1);
    @(negedge clk);
    own_use[slot]  = ticket[2:0];
    own_full[slot] = full;
    own_req[slot]  = 1'b1;
    @(negedge clk);
    @(negedge clk);
  endtask

  // Test sequence
  int     fence_tag;
  int     fills_before;
  int     stores_before;
  int     records_before;
  int     reads_before;
  int     unsent;
  longint t0;
  real    rate;

  initial begin
    for (int s = 0; s < 4; s++) begin
      act_consume[s] = 1'b0;
      own_req[s]     = 1'b0;
      own_full[s]    = 1'b1;
    end
    for (int s = 0; s < 2; s++) wgt_consume[s] = 1'b0;
    for (int i = 0; i < 16; i++) rd_err_seen[i] = 0;

    $display("[%0d] reset", cycle);
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (!dma_idle) fail("not idle after reset");

    // Descriptors, one across a 4 KiB page
    $display("[%0d] descriptor fetches", cycle);
    load_desc(1, 32'h0000_0100);
    load_desc(2, 32'h0000_1ff0);
    wait_drained();
    if (desc_count != 2) fail("descriptor count");

    // Streaming weight load with a fast scratchpad
    $display("[%0d] weight stream, 2048 words", cycle);
    spad_wr_stall_pct = 0;
    spad_drain_pct = 100;
    r_beats = 0;
    r_first = 0;
    load_wgt(3, 32'h0001_0000, 0, 2048);
    wait_wgt_fill(0, 1);
    wait_drained();
    rate = real'(r_beats) / real'(r_last - r_first + 1);
    $display("[%0d]   read bus: %0d beats at %0.3f beats per cycle, %0d bursts outstanding at most",
             cycle, r_beats, rate, max_rd_outst);
    if (max_rd_outst < 4) fail("fewer than four 16-beat bursts outstanding");
    if (rate < 0.7) fail("read bus does not stream");
    consume_wgt(0);

    // Weights near a page end with a busy scratchpad
    $display("[%0d] weight loads across 4 KiB, busy scratchpad", cycle);
    spad_wr_stall_pct = 30;
    spad_drain_pct = 60;
    load_wgt(4, 32'h0002_0fc8, 1, 37);
    load_wgt(5, 32'h0002_2ff8, 0, 5);
    wait_wgt_fill(1, 1);
    wait_wgt_fill(0, 2);
    wait_drained();
    consume_wgt(0);
    consume_wgt(1);
    load_wgt(6, 32'h0002_4000, 1, 0);
    wait_wgt_fill(1, 2);
    consume_wgt(1);

    // A reload of the same weight slot waits until the slot is consumed
    $display("[%0d] weight slot reload", cycle);
    load_wgt(7, 32'h0002_5000, 0, 64);
    load_wgt(8, 32'h0002_6000, 0, 8);
    wait_wgt_fill(0, 3);
    wait_cycles(300);
    if (ar_log_cycle.exists(32'h0002_6000)) fail("weight slot reloaded before it was consumed");
    consume_wgt(0);
    wait_wgt_fill(0, 4);
    wait_drained();
    consume_wgt(0);

    // Input tiles, stride 1 and 2, odd widths, empty tile
    $display("[%0d] input tiles, stride 1 and 2", cycle);
    load_act(6, 32'h0003_0ff0, 1, 0, 3, 13, 3, 44, 0, 0);
    load_act(7, 32'h0004_0000, 2, 0, 2, 19, 2, 41, 1, 0);
    load_act(8, 32'h0004_8000, 0, 0, 4, 5, 5, 25, 1, 0);
    load_act(9, 32'h0004_9000, 3, 0, 0, 8, 2, 16, 0, 0);
    wait_act_fill(1, 1);
    wait_act_fill(2, 1);
    wait_act_fill(0, 1);
    wait_act_fill(3, 1);
    wait_drained();
    for (int s = 0; s < 4; s++) consume_act(s);

    // Fully connected inputs, INT8 and INT16
    $display("[%0d] fully connected spreading", cycle);
    load_fc(10, 32'h0005_0000, 3, 1, 50, 0, 0);
    wait_act_fill(3, 2);
    consume_act(3);
    load_fc(11, 32'h0005_0ee8, 3, 2, 70, 1, 0);
    wait_act_fill(3, 3);
    wait_drained();
    consume_act(3);

    // Short rows keep every read slot busy
    $display("[%0d] short read bursts", cycle);
    load_act(12, 32'h0005_8000, 3, 3, 40, 1, 4, 10, 0, 0);
    wait_act_fill(3, 4);
    wait_drained();
    $display("[%0d]   %0d reads outstanding at most", cycle, max_rd_outst);
    if (max_rd_outst != 8) fail($sformatf("expected 8 reads outstanding, saw %0d", max_rd_outst));
    consume_act(3);

    // Stores with contiguous rows and with gaps between pixels
    $display("[%0d] stores, PIX == WPP and PIX > WPP", cycle);
    preload_slot(1);
    own_slot(1, 1);
    store_tile(1, 32'h0010_0f80, 1, 1, 4, 20, 2, 48, 2);
    wait_drained();
    if (act_releases[1] != 1) fail("store did not release its slot");
    preload_slot(2);
    own_slot(2, 1);
    store_tile(2, 32'h0011_0000, 2, 1, 3, 9, 3, 50, 5);
    own_slot(3, 5);
    store_tile(7, 32'h0011_1000, 3, 5, 0, 8, 2, 16, 2);
    store_status(3, 32'h0011_2fe0, {
                 $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    wait_drained();
    if (act_releases[3] != 1) fail("empty store did not release its slot");

    // A status record passes a store that waits for its slot
    $display("[%0d] status record passes a waiting store", cycle);
    preload_slot(3);
    store_tile(8, 32'h0011_3000, 3, 6, 2, 8, 1, 8, 1);
    store_status(8, 32'h0011_4020, rand_record());
    t0 = cycle;
    while (status_written == 0 || exp_status.size() > 0) begin
      if (cycle - t0 > 2000) fail("status record held behind a waiting store");
      @(posedge clk);
    end
    if (exp_soc.size() != 16) fail("store ran before its slot was filled");
    own_slot(3, 6);
    wait_drained();

    // Rows are stored as the post-processor completes them
    $display("[%0d] store paced by completed rows", cycle);
    preload_slot(2);
    own_slot(2, 2, 1'b0);
    pace_slot = 2;
    pace_rw = 2 * 2;
    pace_reads = 0;
    pace_on = 1'b1;
    store_tile(9, 32'h0011_6000, 2, 2, 5, 12, 2, 32, 2);
    for (int r = 1; r <= 5; r++) begin
      wait_cycles(150);
      if (pace_reads != (r - 1) * 24)
        fail($sformatf("%0d words read with %0d rows completed, expected %0d", pace_reads, r - 1,
                       (r - 1) * 24));
      @(negedge clk);
      out_rows[2] = r;
    end
    wait_cycles(150);
    if (pace_reads != 4 * 24) fail("store read its last row before the fill");
    if (act_releases[2] != 1) fail("store released its slot before the fill");
    own_slot(2, 2, 1'b1);
    wait_drained();
    wait_cycles(4);
    if (pace_reads != 5 * 24) fail("store did not read its last row after the fill");
    if (act_releases[2] != 2) fail("paced store did not release its slot");
    pace_on = 1'b0;

    // Store rate with half of the scratchpad reads refused
    $display("[%0d] store rate, 1024 words", cycle);
    preload_slot(0);
    own_slot(0, 1);
    act_reads = 0;
    rd_first  = 0;
    store_tile(4, 32'h0012_0000, 0, 1, 8, 64, 2, 128, 2);
    wait_drained();
    $display("[%0d]   store rate: %0d words in %0d cycles, %0.3f words per cycle", cycle,
             act_reads, rd_last - rd_first + 1, real'(act_reads) / real'(rd_last - rd_first + 1));
    spad_rd_refuse_pct = 0;
    preload_slot(0);
    own_slot(0, 2);
    act_reads = 0;
    rd_first  = 0;
    store_tile(5, 32'h0013_0000, 0, 2, 8, 64, 2, 128, 2);
    wait_drained();
    $display("[%0d]   store rate with no refusals: %0.3f words per cycle", cycle,
             real'(act_reads) / real'(rd_last - rd_first + 1));

    // Single-word runs keep every write slot busy
    $display("[%0d] short write bursts", cycle);
    preload_slot(0);
    own_slot(0, 3);
    store_tile(6, 32'h0013_8000, 0, 3, 2, 64, 1, 200, 3);
    wait_cycles(20);
    store_status(9, 32'h0013_fe20, rand_record());
    wait_drained();
    $display("[%0d]   %0d writes outstanding at most, %0d store bursts ahead of a status record",
             cycle, max_wr_outst, max_stores_ahead);
    if (max_stores_ahead == 0) fail("status record did not meet queued store bursts");
    if (max_wr_outst != 8) fail($sformatf("expected 8 writes outstanding, saw %0d", max_wr_outst));
    spad_rd_refuse_pct = 50;

    // Store fence
    $display("[%0d] store fence", cycle);
    preload_slot(1);
    own_slot(1, 2);
    fence_tag = stores_done_model + 1;
    store_tile(6, 32'h0014_0000, 1, 2, 4, 32, 2, 64, 2);
    load_act(7, 32'h0015_0000, 2, 3, 2, 8, 2, 16, 0, fence_tag);
    wait_drained();
    if (!ar_log_cycle.exists(32'h0015_0000)) fail("fenced load never issued");
    if (ar_log_cycle[32'h0015_0000] <= last_done_cycle)
      fail("fenced load issued before the store response");
    consume_act(2);

    // Flush in mid-traffic, then clear
    $display("[%0d] flush in mid-traffic", cycle);
    preload_slot(0);
    own_slot(0, 4);
    load_wgt(8, 32'h0016_0000, 0, 2048);
    store_tile(9, 32'h0017_0000, 0, 4, 8, 64, 2, 128, 2);
    load_act(10, 32'h0018_0000, 3, 4, 4, 16, 4, 64, 0, 0);
    wait_cycles(400);
    @(negedge clk);
    checking = 1'b0;
    cmd_flush = 1'b1;
    t0 = cycle;
    while (!dma_idle) @(posedge clk);
    $display("[%0d]   idle %0d cycles after flush", cycle, cycle - t0);
    wait_cycles(50);
    if (ar_q.size() != 0 || aw_q.size() != 0 || b_q.size() != 0 || rvalid || bvalid)
      fail("bursts left outstanding after the flush");
    if (!dma_idle) fail("idle dropped during the flush");
    @(negedge clk);
    cmd_clear = 1'b1;
    @(negedge clk);
    cmd_clear = 1'b0;
    cmd_flush = 1'b0;
    forget_expected();
    wait_cycles(5);
    checking = 1'b1;

    // After the clear the store count restarts at zero
    $display("[%0d] after clear", cycle);
    load_act(11, 32'h0019_0000, 1, 0, 1, 8, 1, 8, 0, 1);
    wait_cycles(300);
    if (ar_log_cycle.exists(32'h0019_0000)) fail("fence ignored after clear");
    preload_slot(2);
    own_slot(2, 0);
    store_tile(12, 32'h001a_0000, 2, 0, 1, 8, 1, 8, 1);
    wait_act_fill(1, act_fills[1] + 1);
    wait_drained();
    load_wgt(13, 32'h001b_0000, 1, 64);
    wait_drained();
    consume_wgt(1);

    // Error responses, one in the middle of a burst. Every error stops its layer
    // and later ones until the clear, so each part ends with a flush and clear.
    $display("[%0d] error responses", cycle);
    err_lo.push_back(32'h0006_0028);
    err_hi.push_back(32'h0006_0030);
    err_lo.push_back(32'h0007_0030);
    err_hi.push_back(32'h0007_0038);
    err_lo.push_back(32'h0007_1040);
    err_hi.push_back(32'h0007_1048);
    load_wgt(12, 32'h0006_0000, 1, 16);
    wait_wgt_fill(1, wgt_fills[1] + 1);
    wait_drained();
    if (rd_err_seen[12] == 0) fail("read error not reported with its tag");
    for (int i = 0; i < 16; i++)
    if (i != 12 && rd_err_seen[i] != 0) fail("read error reported with a wrong tag");
    consume_wgt(1);
    flush_clear();
    store_status(13, 32'h0007_0020, '1);
    wait_drained();
    flush_clear();

    // A tile store reports its first error once, at that response
    $display("[%0d] write error in the first burst of a store", cycle);
    preload_slot(2);
    own_slot(2, 0);
    b_hold = 1'b1;
    store_tile(14, 32'h0007_1000, 2, 0, 2, 8, 2, 16, 2);
    while (b_q.size() < 2) @(negedge clk);
    b_hold = 1'b0;
    wait_drained();
    flush_clear();

    // A read error stops the queued bursts of its layer and the next layer's load
    $display("[%0d] read error with bursts of its layer and the next queued", cycle);
    err_lo.push_back(32'h0030_0018);
    err_hi.push_back(32'h0030_0020);
    load_wgt(5, 32'h0030_0000, 0, 2048);
    load_wgt(6, 32'h0031_0000, 1, 64);
    fills_before = wgt_fills[0] + wgt_fills[1];
    while (rd_err_at < 0) @(posedge clk);
    t0 = cycle;
    while (!dma_idle || cycle - t0 < 500) @(posedge clk);
    check_none_after(ar_raised, rd_err_at, 32'h0030_0000, 32'h0030_4000, "read of the failing layer");
    check_none_after(ar_raised, rd_err_at, 32'h0031_0000, 32'h0031_0200, "read of the next layer");
    if (wgt_fills[0] + wgt_fills[1] != fills_before) fail("stopped weight load filled its slot");
    if (rd_err_seen[5] == 0) fail("read error not reported with its tag");
    $display("[%0d]   idle with the failing load held after %0d of its 128 bursts", cycle,
             count_raised(ar_raised, 32'h0030_0000, 32'h0030_4000));
    flush_clear();
    load_wgt(7, 32'h0032_0000, 0, 16);
    wait_wgt_fill(0, wgt_fills[0] + 1);
    wait_drained();
    consume_wgt(0);

    // A write error stops the queued stores of its layer and the next one, and the
    // previous layer's status record behind them is still written
    $display("[%0d] write error with stores queued ahead of an earlier record", cycle);
    err_lo.push_back(32'h0040_0000);
    err_hi.push_back(32'h0040_0008);
    preload_slot(0);
    preload_slot(3);
    own_slot(0, 0);
    own_slot(3, 0);
    b_hold = 1'b1;
    stores_before = stores_addressed;
    records_before = status_written;
    exp_soc.push_back('{32'h0040_0000, act_mem[0][0]});
    exp_soc.push_back('{32'h0040_0010, act_mem[1][0]});
    exp_done.push_back('{9, 1'b1, 1'b1});
    push_wr(wcmd(WCMD_TILE, 9, 32'h0040_0000, 0, 0, 1, 8, 1, 16, 2, 1, 1, '0));
    while (stores_addressed == stores_before) @(negedge clk);
    aw_hold = 1'b1;
    while (!awvalid) @(negedge clk);
    push_wr(wcmd(WCMD_TILE, 10, 32'h0041_0000, 3, 0, 1, 8, 1, 16, 2, 1, 1, '0));
    wait_cycles(300);
    store_status(8, 32'h0042_0020, rand_record());
    while (exp_status[0].taken < 0) @(negedge clk);
    wait_cycles(50);
    b_hold = 1'b0;
    while (wr_err_at < 0) @(negedge clk);
    wait_cycles(5);
    aw_hold = 1'b0;
    wait_drained();
    wait_cycles(200);
    check_none_after(aw_raised, wr_err_at, 32'h0040_0000, 32'h0040_0100, "store of the failing layer");
    check_none_after(aw_raised, wr_err_at, 32'h0041_0000, 32'h0041_0100, "store of the next layer");
    if (status_written != records_before + 1) fail("earlier status record not written");
    flush_clear();

    // A read error leaves a store of its layer waiting for rows that never complete,
    // and the previous layer's status record behind it still completes
    $display("[%0d] read error with a store waiting for rows", cycle);
    err_lo.push_back(32'h0052_0000);
    err_hi.push_back(32'h0052_0008);
    preload_slot(2);
    own_slot(2, 0, 1'b0);
    push_wr(wcmd(WCMD_TILE, 11, 32'h0050_0000, 2, 0, 2, 8, 1, 16, 1, 1, 1, '0));
    store_status(10, 32'h0051_0020, rand_record());
    load_wgt(11, 32'h0052_0000, 0, 16);
    while (rd_err_at < 0) @(posedge clk);
    @(negedge clk);
    out_rows[2] = 1;
    wait_wgt_fill(0, wgt_fills[0] + 1);
    wait_drained();
    wait_cycles(300);
    if (!dma_idle) fail("not idle with the failing store left");
    check_none_after(aw_raised, rd_err_at, 32'h0050_0000, 32'h0050_0100, "store of the failing layer");
    if (rd_err_seen[11] == 0) fail("read error not reported with its tag");
    consume_wgt(0);
    flush_clear();

    // A dropped burst takes the last beat length entry behind seven bursts waiting
    // for their beats, and the previous layer's record is raised next. The bursts
    // carry two beats, because a burst's entry is freed once its last beat is loaded
    // and one beat is loaded while WREADY is low.
    $display("[%0d] dropped burst behind seven bursts waiting for their beats", cycle);
    err_lo.push_back(32'h0064_0000);
    err_hi.push_back(32'h0064_0008);
    preload_slot(0);
    preload_slot(3);
    own_slot(0, 0);
    own_slot(3, 0);
    aw_hold = 1'b1;
    w_hold = 1'b1;
    reads_before = act_reads;
    store_tile(3, 32'h0061_0000, 0, 0, 1, 7, 2, 32, 3);
    push_wr(wcmd(WCMD_TILE, 4, 32'h0062_0000, 3, 0, 1, 2, 1, 16, 1, 1, 1, '0));
    while (act_reads < reads_before + 16) @(posedge clk);
    wait_cycles(20);

    // Stop layer 4 with its store burst buffered behind the held addresses
    fills_before = wgt_fills[0];
    load_wgt(4, 32'h0064_0000, 0, 16);
    while (rd_err_at < 0) @(posedge clk);
    store_status(3, 32'h0063_0020, rand_record());
    while (exp_status[0].taken < 0) @(negedge clk);
    wait_cycles(20);

    // Accept the addresses while the beats are held
    aw_hold = 1'b0;
    wait_cycles(200);
    unsent = 0;
    foreach (aw_q[i]) if (aw_q[i].got == 0) unsent++;
    $display("[%0d]   %0d bursts addressed with no beats sent", cycle, unsent);
    if (unsent < 7)
      fail($sformatf("%0d bursts waiting for their beats, expected at least 7", unsent));
    w_hold = 1'b0;

    // Release the beats and wait for the stores, the record and idle
    t0 = cycle;
    while (exp_soc.size() > 0 || exp_done.size() > 0 || exp_status.size() > 0 ||
           exp_st_done.size() > 0 || exp_spad.size() > 0 || !dma_idle) begin
      if (cycle - t0 > 3000)
        fail($sformatf(
             "%0d store words, %0d records and %0d completions missing after the beats resumed",
             exp_soc.size(),
             exp_status.size(),
             exp_done.size() + exp_st_done.size()
             ));
      @(posedge clk);
    end
    $display("[%0d]   stores and record written %0d cycles after the beats resumed", cycle,
             cycle - t0);
    check_none_after(aw_raised, rd_err_at, 32'h0062_0000, 32'h0062_0100, "store of the failing layer");
    if (rd_err_seen[4] == 0) fail("read error not reported with its tag");
    wait_wgt_fill(0, fills_before + 1);
    consume_wgt(0);
    flush_clear();

    if (act_fills[1] == 0 || done_count == 0) fail("nothing completed");
    if (rows_landed == 0) fail("no landed rows checked");
    $display("[%0d] %0d descriptors, %0d landed rows and %0d write completions checked", cycle,
             desc_count, rows_landed, done_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
