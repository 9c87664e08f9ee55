// DMA write engine

module wf_dma_wr (
    clk,
    rst_n,
    cmd_wr_valid,
    cmd_wr_cmd,
    dma_wr_ready,
    cmd_st_valid,
    cmd_st_cmd,
    dma_st_ready,
    dma_wr_done,
    dma_wr_done_err,
    dma_wr_done_tag,
    dma_wr_done_status,
    dma_wr_resp_err,
    dma_wr_resp_tag,
    dma_rd_resp_err,
    dma_rd_resp_tag,
    cmd_flush,
    cmd_clear,
    dma_stores_done,
    dma_wr_idle,
    tok_act_use,
    tok_act_full,
    tok_out_rows,
    dma_act_release,
    dma_act_rd_valid,
    dma_act_rd_bank,
    dma_act_rd_addr,
    spad_dma_rd_ready,
    spad_dma_rd_data_valid,
    spad_dma_rd_data,
    awaddr,
    awlen,
    awvalid,
    awready,
    wdata,
    wlast,
    wvalid,
    wready,
    bresp,
    bvalid,
    bready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cmd_wr_valid;
  input wire [WCMD_W-1:0] cmd_wr_cmd;
  output wire dma_wr_ready;
  input wire cmd_st_valid;
  input wire [WCMD_W-1:0] cmd_st_cmd;
  output wire dma_st_ready;
  output reg dma_wr_done;
  output reg dma_wr_done_err;
  output reg [WCMD_TAG_W-1:0] dma_wr_done_tag;
  output reg dma_wr_done_status;
  output wire dma_wr_resp_err;
  output wire [WCMD_TAG_W-1:0] dma_wr_resp_tag;
  input wire dma_rd_resp_err;
  input wire [WCMD_TAG_W-1:0] dma_rd_resp_tag;
  input wire cmd_flush;
  input wire cmd_clear;
  output reg [7:0] dma_stores_done;
  output wire dma_wr_idle;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  output wire [SPAD_ACT_SLOTS-1:0] dma_act_release;
  output wire dma_act_rd_valid;
  output wire [2:0] dma_act_rd_bank;
  output wire [SPAD_ACT_AW-1:0] dma_act_rd_addr;
  input wire spad_dma_rd_ready;
  input wire spad_dma_rd_data_valid;
  input wire [SPAD_WORD_W-1:0] spad_dma_rd_data;
  output reg [AXI_ADDR_W-1:0] awaddr;
  output wire [7:0] awlen;
  output reg awvalid;
  input wire awready;
  output reg [AXI_DATA_W-1:0] wdata;
  output reg wlast;
  output reg wvalid;
  input wire wready;
  input wire [1:0] bresp;
  input wire bvalid;
  output wire bready;

  localparam integer SEQ_BURST_W = AXI_ADDR_W + 4 + 1 + WCMD_TAG_W + 1;
  localparam integer BRESP_FIFO_W = 1 + WCMD_TAG_W + 1;
  localparam integer WBUF_DEPTH = 64;
  localparam integer WBUF_LVL_W = 7;
  localparam integer OUTST_W = 4;
  localparam [WBUF_LVL_W-1:0] WBUF_WORDS = WBUF_DEPTH[WBUF_LVL_W-1:0];
  localparam [OUTST_W-1:0] WR_OUTST_MAX = AXI_WR_OUTSTANDING[OUTST_W-1:0];
  localparam [OUTST_W-1:0] OUTST_ONE = 1;

  // Unused FIFO status
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       2:0] wq_level;
  wire              wbuf_wr_ready;
  wire [       6:0] wbuf_level;
  wire [       4:0] pend_level;
  wire [       3:0] wlen_level;
  wire              bq_wr_ready;
  wire [       3:0] bq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Command queue
  wire              wq_valid;
  wire              wq_pop;
  wire [WCMD_W-1:0] wq_cmd;

  wf_fifo #(
      .WIDTH(WCMD_W),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(cmd_wr_valid),
      .wr_ready(dma_wr_ready),
      .wr_data (cmd_wr_cmd),
      .rd_valid(wq_valid),
      .rd_ready(wq_pop),
      .rd_data (wq_cmd),
      .level   (wq_level)
  );

  // Sequencer
  wire                   seq_push;
  wire [ AXI_DATA_W-1:0] seq_push_data;
  wire                   seq_reserve;
  wire                   seq_burst_valid;
  wire [SEQ_BURST_W-1:0] seq_burst;
  wire                   seq_burst_ready;
  wire                   seq_empty_done;
  wire [ WCMD_TAG_W-1:0] seq_empty_tag;
  wire                   seq_idle;
  wire                   wr_quiet;
  reg  [ WBUF_LVL_W-1:0] wr_reserved;
  wire                   wr_stop_valid;
  wire [ WCMD_TAG_W-1:0] wr_stop_tag;

  wf_dma_wr_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_flush             (cmd_flush),
      .cmd_clear             (cmd_clear),
      .dma_stop_valid        (wr_stop_valid),
      .dma_stop_tag          (wr_stop_tag),
      .wq_valid              (wq_valid),
      .wq_cmd                (wq_cmd),
      .wq_pop                (wq_pop),
      .st_valid              (cmd_st_valid),
      .st_cmd                (cmd_st_cmd),
      .st_pop                (dma_st_ready),
      .tok_act_use           (tok_act_use),
      .tok_act_full          (tok_act_full),
      .tok_out_rows          (tok_out_rows),
      .dma_act_release       (dma_act_release),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (dma_act_rd_bank),
      .dma_act_rd_addr       (dma_act_rd_addr),
      .spad_dma_rd_ready     (spad_dma_rd_ready),
      .spad_dma_rd_data_valid(spad_dma_rd_data_valid),
      .spad_dma_rd_data      (spad_dma_rd_data),
      .seq_push              (seq_push),
      .seq_push_data         (seq_push_data),
      .wbuf_room             (wr_reserved != WBUF_WORDS),
      .seq_reserve           (seq_reserve),
      .seq_burst_valid       (seq_burst_valid),
      .seq_burst             (seq_burst),
      .seq_burst_ready       (seq_burst_ready),
      .wr_quiet              (wr_quiet),
      .seq_empty_done        (seq_empty_done),
      .seq_empty_tag         (seq_empty_tag),
      .seq_idle              (seq_idle)
  );

  // Write data buffer
  wire                  wbuf_valid;
  wire                  wbuf_pop;
  wire [AXI_DATA_W-1:0] wbuf_data;

  wf_sram_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(seq_push),
      .wr_ready(wbuf_wr_ready),
      .wr_data (seq_push_data),
      .rd_valid(wbuf_valid),
      .rd_ready(wbuf_pop),
      .rd_data (wbuf_data),
      .level   (wbuf_level)
  );

  // Bursts waiting for their address
  wire                   pend_valid;
  wire                   pend_pop;
  wire [SEQ_BURST_W-1:0] pend;

  wf_fifo #(
      .WIDTH(SEQ_BURST_W),
      .DEPTH(16)
  ) u_pend_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(seq_burst_valid),
      .wr_ready(seq_burst_ready),
      .wr_data (seq_burst),
      .rd_valid(pend_valid),
      .rd_ready(pend_pop),
      .rd_data (pend),
      .level   (pend_level)
  );

  wire [AXI_ADDR_W-1:0] pend_addr = pend[SEQ_BURST_W-1-:AXI_ADDR_W];
  wire [3:0] pend_len_m1 = pend[WCMD_TAG_W+5:WCMD_TAG_W+2];
  wire [4:0] pend_len = {1'b0, pend_len_m1} + 5'd1;
  wire [WCMD_TAG_W-1:0] pend_tag = pend[WCMD_TAG_W:1];

  // Raise an address once the whole burst is buffered
  reg [WBUF_LVL_W-1:0] wr_avail;
  reg [OUTST_W-1:0] wr_outst;
  reg [3:0] aw_len_m1;
  reg [BRESP_FIFO_W-1:0] aw_info;
  wire wlen_ready;

  // Stop a burst of the failing layer or a later one. The raise also checks
  // this cycle's error responses, so no such burst is raised after one.
  wire [WCMD_TAG_W-1:0] pend_stop_gap = pend_tag - wr_stop_tag;
  wire [WCMD_TAG_W-1:0] pend_rd_gap = pend_tag - dma_rd_resp_tag;
  wire [WCMD_TAG_W-1:0] pend_wr_gap = pend_tag - dma_wr_resp_tag;
  wire pend_held = wr_stop_valid && !pend_stop_gap[WCMD_TAG_W-1];
  wire pend_stopped = pend_held || (dma_rd_resp_err && !pend_rd_gap[WCMD_TAG_W-1]) ||
                      (dma_wr_resp_err && !pend_wr_gap[WCMD_TAG_W-1]);
  wire pend_whole = ({2'b00, pend_len} <= wr_avail);

  // The length queue also holds dropped bursts, so a raise needs its room
  // as well as an outstanding slot.
  wire aw_raise = pend_valid && !awvalid && !cmd_flush && !pend_stopped &&
                  (wr_outst < WR_OUTST_MAX) && wlen_ready && pend_whole;
  wire aw_fire = awvalid && awready;

  // Drop a stopped burst once its words are buffered. Its words then leave the
  // buffer in order behind the beats of every addressed burst.
  wire aw_drop = pend_valid && !awvalid && !cmd_flush && pend_held && pend_whole && wlen_ready;

  assign pend_pop = aw_raise || aw_drop;
  assign awlen    = {4'd0, aw_len_m1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid   <= 1'b0;
      awaddr    <= {AXI_ADDR_W{1'b0}};
      aw_len_m1 <= 4'd0;
      aw_info   <= {BRESP_FIFO_W{1'b0}};
    end else if (cmd_clear) begin
      awvalid <= 1'b0;
    end else begin
      if (aw_fire) awvalid <= 1'b0;
      if (aw_raise) begin
        awvalid   <= 1'b1;
        awaddr    <= pend_addr;
        aw_len_m1 <= pend_len_m1;
        aw_info   <= pend[BRESP_FIFO_W-1:0];
      end
    end
  end

  // Beats in flight per addressed or dropped burst
  wire                    wlen_push = aw_fire || aw_drop;
  wire                    wlen_valid;
  wire                    wlen_pop;
  wire [             3:0] wlen_m1;
  wire                    wlen_drop;
  wire                    bq_valid;
  wire                    bq_pop;
  wire [BRESP_FIFO_W-1:0] bq_info;

  wf_fifo #(
      .WIDTH(5),
      .DEPTH(AXI_WR_OUTSTANDING)
  ) u_wlen_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(wlen_push),
      .wr_ready(wlen_ready),
      .wr_data (aw_drop ? {1'b1, pend_len_m1} : {1'b0, aw_len_m1}),
      .rd_valid(wlen_valid),
      .rd_ready(wlen_pop),
      .rd_data ({wlen_drop, wlen_m1}),
      .level   (wlen_level)
  );

  wf_fifo #(
      .WIDTH(BRESP_FIFO_W),
      .DEPTH(AXI_WR_OUTSTANDING)
  ) u_bq_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(aw_fire),
      .wr_ready(bq_wr_ready),
      .wr_data (aw_info),
      .rd_valid(bq_valid),
      .rd_ready(bq_pop),
      .rd_data (bq_info),
      .level   (bq_level)
  );

  // Send write beats of addressed bursts and discard the words of dropped ones
  reg  [3:0] w_beat;
  wire       w_load = wlen_valid && wbuf_valid && (wlen_drop || !wvalid || wready);
  wire       w_load_last = (w_beat == wlen_m1);
  wire       w_send = w_load && !wlen_drop;

  assign wbuf_pop = w_load;
  assign wlen_pop = w_load && w_load_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      wlast  <= 1'b0;
      w_beat <= 4'd0;
    end else if (cmd_clear) begin
      wvalid <= 1'b0;
      wlast  <= 1'b0;
      w_beat <= 4'd0;
    end else begin
      if (wvalid && wready) wvalid <= 1'b0;
      if (w_send) begin
        wvalid <= 1'b1;
        wlast  <= w_load_last;
      end
      if (w_load) w_beat <= w_load_last ? 4'd0 : w_beat + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (w_send) wdata <= wbuf_data;
  end

  // Count buffered words, reservations and outstanding bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_avail    <= {WBUF_LVL_W{1'b0}};
      wr_reserved <= {WBUF_LVL_W{1'b0}};
      wr_outst    <= {OUTST_W{1'b0}};
    end else if (cmd_clear) begin
      wr_avail    <= {WBUF_LVL_W{1'b0}};
      wr_reserved <= {WBUF_LVL_W{1'b0}};
      wr_outst    <= {OUTST_W{1'b0}};
    end else begin
      wr_avail <= wr_avail + {{(WBUF_LVL_W - 1) {1'b0}}, seq_push} -
                  (pend_pop ? {2'b00, pend_len} : {WBUF_LVL_W{1'b0}});
      wr_reserved <= wr_reserved + {{(WBUF_LVL_W - 1) {1'b0}}, seq_reserve} -
                     {{(WBUF_LVL_W - 1) {1'b0}}, wbuf_pop};
      wr_outst <= wr_outst + (aw_raise ? OUTST_ONE : {OUTST_W{1'b0}}) -
                  (bq_pop ? OUTST_ONE : {OUTST_W{1'b0}});
    end
  end

  // Collect responses and report each command once
  // A tile store reports its first error response at once, because its later
  // bursts can be dropped. Its last response then only counts the store. Status
  // records are single bursts and can sit between the bursts of a store.
  reg b_ready_q;
  reg b_err_sent;
  wire b_fire = bvalid && b_ready_q;
  wire b_err = (bresp != AXI_RESP_OKAY);
  wire bq_last = bq_info[WCMD_TAG_W+1];
  wire bq_tile = bq_info[0];
  wire [WCMD_TAG_W-1:0] bq_tag = bq_info[WCMD_TAG_W:1];
  wire bq_report = !bq_tile || (!b_err_sent && (bq_last || b_err));

  assign bready = b_ready_q;
  assign bq_pop = b_fire && bq_valid;
  assign wr_quiet = !pend_valid && !awvalid && (wr_outst == {OUTST_W{1'b0}});

  assign dma_wr_resp_err = bq_pop && b_err;
  assign dma_wr_resp_tag = bq_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q          <= 1'b0;
      b_err_sent         <= 1'b0;
      dma_wr_done        <= 1'b0;
      dma_wr_done_err    <= 1'b0;
      dma_wr_done_tag    <= {WCMD_TAG_W{1'b0}};
      dma_wr_done_status <= 1'b0;
      dma_stores_done    <= 8'd0;
    end else if (cmd_clear) begin
      b_ready_q       <= 1'b1;
      b_err_sent      <= 1'b0;
      dma_wr_done     <= 1'b0;
      dma_stores_done <= 8'd0;
    end else begin
      b_ready_q   <= 1'b1;
      dma_wr_done <= 1'b0;
      if (bq_pop) begin
        if (bq_tile && bq_last) begin
          b_err_sent      <= 1'b0;
          dma_stores_done <= dma_stores_done + 8'd1;
        end else if (bq_tile && b_err) begin
          b_err_sent <= 1'b1;
        end
        if (bq_report) begin
          dma_wr_done        <= 1'b1;
          dma_wr_done_err    <= b_err;
          dma_wr_done_tag    <= bq_tag;
          dma_wr_done_status <= !bq_tile;
        end
      end else if (seq_empty_done) begin
        dma_wr_done        <= 1'b1;
        dma_wr_done_err    <= 1'b0;
        dma_wr_done_tag    <= seq_empty_tag;
        dma_wr_done_status <= 1'b0;
        dma_stores_done    <= dma_stores_done + 8'd1;
      end
    end
  end

  // Keep the earliest error tag of both engines
  wf_dma_stop #(
      .TAG_W(WCMD_TAG_W)
  ) u_stop (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (cmd_clear),
      .rd_err    (dma_rd_resp_err),
      .rd_tag    (dma_rd_resp_tag),
      .wr_err    (dma_wr_resp_err),
      .wr_tag    (dma_wr_resp_tag),
      .stop_valid(wr_stop_valid),
      .stop_tag  (wr_stop_tag)
  );

  assign dma_wr_idle = (wr_outst == {OUTST_W{1'b0}}) && !awvalid && !wvalid && !wlen_valid &&
                       seq_idle;

endmodule
