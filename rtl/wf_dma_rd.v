// DMA read engine

module wf_dma_rd (
    clk,
    rst_n,
    cmd_rd_valid,
    cmd_rd_cmd,
    dma_rd_ready,
    dma_desc_valid,
    dma_desc_data,
    dma_rd_err,
    dma_rd_err_tag,
    dma_rd_resp_err,
    dma_rd_resp_tag,
    dma_wr_resp_err,
    dma_wr_resp_tag,
    cmd_flush,
    cmd_clear,
    dma_stores_done,
    dma_rd_idle,
    tok_act_use,
    tok_act_full,
    tok_wgt_full,
    dma_act_fill,
    dma_act_row,
    dma_wgt_fill,
    dma_act_wr_valid,
    dma_act_wr_bank,
    dma_act_wr_addr,
    dma_act_wr_data,
    spad_dma_act_wr_ready,
    spad_dma_act_wr_done,
    dma_wgt_wr_valid,
    dma_wgt_wr_bank,
    dma_wgt_wr_addr,
    dma_wgt_wr_data,
    spad_dma_wgt_wr_ready,
    spad_dma_wgt_wr_done,
    araddr,
    arlen,
    arvalid,
    arready,
    rdata,
    rresp,
    rlast,
    rvalid,
    rready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cmd_rd_valid;
  input wire [RCMD_W-1:0] cmd_rd_cmd;
  output wire dma_rd_ready;
  output wire dma_desc_valid;
  output wire [4*AXI_DATA_W-1:0] dma_desc_data;
  output reg dma_rd_err;
  output reg [RCMD_TAG_W-1:0] dma_rd_err_tag;
  output wire dma_rd_resp_err;
  output wire [RCMD_TAG_W-1:0] dma_rd_resp_tag;
  input wire dma_wr_resp_err;
  input wire [RCMD_TAG_W-1:0] dma_wr_resp_tag;
  input wire cmd_flush;
  input wire cmd_clear;
  input wire [7:0] dma_stores_done;
  output wire dma_rd_idle;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  output wire [SPAD_ACT_SLOTS-1:0] dma_act_fill;
  output wire [SPAD_ACT_SLOTS-1:0] dma_act_row;
  output wire [SPAD_WGT_SLOTS-1:0] dma_wgt_fill;
  output wire dma_act_wr_valid;
  output wire [2:0] dma_act_wr_bank;
  output wire [SPAD_ACT_AW-1:0] dma_act_wr_addr;
  output wire [SPAD_WORD_W-1:0] dma_act_wr_data;
  input wire spad_dma_act_wr_ready;
  input wire [SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  output wire dma_wgt_wr_valid;
  output wire [1:0] dma_wgt_wr_bank;
  output wire [SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  output wire [SPAD_WORD_W-1:0] dma_wgt_wr_data;
  input wire spad_dma_wgt_wr_ready;
  input wire [SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  output wire [AXI_ADDR_W-1:0] araddr;
  output wire [7:0] arlen;
  output wire arvalid;
  input wire arready;
  input wire [AXI_DATA_W-1:0] rdata;
  input wire [1:0] rresp;
  input wire rlast;
  input wire rvalid;
  output wire rready;

  localparam integer RBUF_DEPTH = 64;
  localparam integer RBUF_LVL_W = 7;
  localparam integer OUTST_W = 4;
  localparam integer ROW_WORDS_W = RCMD_PIXELS_W + RCMD_WPP_W;
  localparam integer TAG_FIFO_W = 5;
  localparam [RBUF_LVL_W-1:0] RBUF_WORDS = RBUF_DEPTH[RBUF_LVL_W-1:0];
  localparam [OUTST_W-1:0] RD_OUTST_MAX = AXI_RD_OUTSTANDING[OUTST_W-1:0];
  localparam [4:0] MAX_BEATS = AXI_MAX_BEATS[4:0];
  localparam integer MUL_LAST = RCMD_PIXELS_W - 1;
  localparam [3:0] MUL_STEPS = MUL_LAST[3:0];
  localparam [ROW_WORDS_W-1:0] DESC_WORDS = 4;

  localparam [2:0] AG_IDLE = 3'd0;
  localparam [2:0] AG_MUL = 3'd1;
  localparam [2:0] AG_WAIT = 3'd2;
  localparam [2:0] AG_CALC = 3'd3;
  localparam [2:0] AG_ADDR = 3'd4;

  // Unused FIFO status
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       2:0] rq_level;
  wire [       2:0] route_cmd_level;
  wire [       3:0] route_tag_level;
  wire [       3:0] rtag_level;
  wire              rbuf_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Command queue
  wire              rq_valid;
  wire              rq_pop;
  wire [RCMD_W-1:0] rq_cmd;

  wf_fifo #(
      .WIDTH(RCMD_W),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(cmd_rd_valid),
      .wr_ready(dma_rd_ready),
      .wr_data (cmd_rd_cmd),
      .rd_valid(rq_valid),
      .rd_ready(rq_pop),
      .rd_data (rq_cmd),
      .level   (rq_level)
  );

  // Address generator state
  reg [2:0] ag_state;
  reg [RCMD_W-1:0] ag_cmd;
  reg [3:0] ag_mul_step;
  reg [RCMD_PIXELS_W-1:0] ag_mul_a;
  reg [ROW_WORDS_W-1:0] ag_mul_b;
  reg [ROW_WORDS_W-1:0] ag_row_words;
  reg [AXI_ADDR_W-1:0] ag_row_addr;
  reg [AXI_ADDR_W-1:0] ag_row_next;
  reg [AXI_ADDR_W-1:0] ag_run_addr;
  reg [ROW_WORDS_W-1:0] ag_run_left;
  reg [RCMD_ROWS_W-1:0] ag_rows_left;
  reg [4:0] ag_len;
  reg [3:0] ag_len_m1;
  reg ag_run_last;
  reg ag_cmd_last;
  reg ag_ar_valid;
  reg [OUTST_W-1:0] ag_outst;
  reg [RBUF_LVL_W-1:0] ag_reserved;
  reg [SPAD_ACT_SLOTS-1:0] ag_act_busy;
  reg [SPAD_WGT_SLOTS-1:0] ag_wgt_busy;
  reg [SPAD_ACT_SLOTS-1:0] ag_act_fill_now;
  reg [SPAD_WGT_SLOTS-1:0] ag_wgt_fill_now;

  wire [1:0] ag_kind = ag_cmd[RCMD_KIND_LSB+:RCMD_KIND_W];
  wire [RCMD_TAG_W-1:0] ag_tag = ag_cmd[RCMD_TAG_LSB+:RCMD_TAG_W];
  wire [RCMD_SLOT_W-1:0] ag_slot = ag_cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W];
  wire [RCMD_TICKET_W-1:0] ag_ticket = ag_cmd[RCMD_TICKET_LSB+:RCMD_TICKET_W];
  wire [RCMD_PITCH_W-1:0] ag_pitch = ag_cmd[RCMD_PITCH_LSB+:RCMD_PITCH_W];
  wire [RCMD_FENCE_W-1:0] ag_fence = ag_cmd[RCMD_FENCE_LSB+:RCMD_FENCE_W];
  wire ag_is_desc = (ag_kind == RCMD_DESC);
  wire ag_is_wgt = (ag_kind == RCMD_WGT);

  // Token, fence and slot checks
  // A slot also waits for its own previous fill. The generator runs up to 64 beats
  // ahead of the router, and the full flag does not rise until that fill.
  wire [RCMD_FENCE_W-1:0] ag_fence_diff = dma_stores_done - ag_fence;
  wire ag_fence_ok = !ag_fence_diff[RCMD_FENCE_W-1];
  wire [SPAD_TICKET_W-1:0] ag_use = tok_act_use[ag_slot*SPAD_TICKET_W+:SPAD_TICKET_W];
  wire                     ag_act_ok = (ag_use == ag_ticket) && !tok_act_full[ag_slot] &&
                                       !ag_act_busy[ag_slot] && ag_fence_ok;
  wire ag_wgt_ok = !tok_wgt_full[ag_slot[0]] && !ag_wgt_busy[ag_slot[0]];
  wire ag_tok_ok = ag_is_desc || (ag_is_wgt ? ag_wgt_ok : ag_act_ok);
  wire ag_empty = (ag_row_words == {ROW_WORDS_W{1'b0}}) || (ag_rows_left == {RCMD_ROWS_W{1'b0}});

  // Burst length to the page end, the run end or 16 beats
  wire ag_page_tail = (ag_run_addr[11:7] == 5'h1f);
  wire [4:0] ag_to_page = ag_page_tail ? (MAX_BEATS - {1'b0, ag_run_addr[6:3]}) : MAX_BEATS;
  wire ag_run_short = (ag_run_left < {{(ROW_WORDS_W - 5) {1'b0}}, ag_to_page});
  wire [4:0] ag_len_next = ag_run_short ? ag_run_left[4:0] : ag_to_page;

  // Route queues
  wire route_cmd_ready;
  wire route_cmd_valid;
  wire [RCMD_W-1:0] route_cmd;
  wire route_cmd_pop;
  wire route_tag_ready;
  wire route_tag_valid;
  wire [TAG_FIFO_W-1:0] route_tag;
  wire route_tag_pop;
  wire rtag_ready;
  wire rtag_valid;
  wire [RCMD_TAG_W-1:0] rtag;

  // Earliest error tag of either engine since the last clear
  wire rd_stop_valid;
  wire [RCMD_TAG_W-1:0] rd_stop_tag;

  // Hold a command of the failing layer or a later one. The raise also checks
  // this cycle's error responses, so no such burst is raised after one.
  wire [RCMD_TAG_W-1:0] ag_stop_gap = ag_tag - rd_stop_tag;
  wire [RCMD_TAG_W-1:0] ag_rd_gap = ag_tag - dma_rd_resp_tag;
  wire [RCMD_TAG_W-1:0] ag_wr_gap = ag_tag - dma_wr_resp_tag;
  wire ag_held = rd_stop_valid && !ag_stop_gap[RCMD_TAG_W-1];
  wire ag_stopped = ag_held || (dma_rd_resp_err && !ag_rd_gap[RCMD_TAG_W-1]) ||
                    (dma_wr_resp_err && !ag_wr_gap[RCMD_TAG_W-1]);

  wire ag_start = (ag_state == AG_WAIT) && ag_tok_ok && !cmd_flush && !ag_held &&
                  (ag_empty || route_cmd_ready);
  wire ag_room = ({1'b0, ag_reserved} + {3'd0, ag_len} <= {1'b0, RBUF_WORDS});
  wire ag_raise = (ag_state == AG_ADDR) && !ag_ar_valid && !cmd_flush && !ag_stopped && ag_room &&
                  (ag_outst < RD_OUTST_MAX) && route_tag_ready && rtag_ready;
  wire ag_fire = ag_ar_valid && arready;

  assign rq_pop = (ag_state == AG_IDLE) && rq_valid && !cmd_flush;

  // Read data side
  wire                  r_fire = rvalid && rready;
  wire                  rbuf_valid;
  wire                  rbuf_pop;
  wire [AXI_DATA_W-1:0] rbuf_data;
  wire [RBUF_LVL_W-1:0] rbuf_level;
  reg                   r_ready_q;

  assign rready = r_ready_q;

  // Fill lines from the router
  wire [SPAD_ACT_SLOTS-1:0] route_act_fill;
  wire [SPAD_WGT_SLOTS-1:0] route_wgt_fill;
  wire                      route_idle;

  assign dma_act_fill = route_act_fill | ag_act_fill_now;
  assign dma_wgt_fill = route_wgt_fill | ag_wgt_fill_now;

  // Sequence the address generator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ag_state        <= AG_IDLE;
      ag_cmd          <= {RCMD_W{1'b0}};
      ag_mul_step     <= 4'd0;
      ag_mul_a        <= {RCMD_PIXELS_W{1'b0}};
      ag_mul_b        <= {ROW_WORDS_W{1'b0}};
      ag_row_words    <= {ROW_WORDS_W{1'b0}};
      ag_row_addr     <= {AXI_ADDR_W{1'b0}};
      ag_row_next     <= {AXI_ADDR_W{1'b0}};
      ag_run_addr     <= {AXI_ADDR_W{1'b0}};
      ag_run_left     <= {ROW_WORDS_W{1'b0}};
      ag_rows_left    <= {RCMD_ROWS_W{1'b0}};
      ag_len          <= 5'd0;
      ag_len_m1       <= 4'd0;
      ag_run_last     <= 1'b0;
      ag_cmd_last     <= 1'b0;
      ag_ar_valid     <= 1'b0;
      ag_act_busy     <= {SPAD_ACT_SLOTS{1'b0}};
      ag_wgt_busy     <= {SPAD_WGT_SLOTS{1'b0}};
      ag_act_fill_now <= {SPAD_ACT_SLOTS{1'b0}};
      ag_wgt_fill_now <= {SPAD_WGT_SLOTS{1'b0}};
    end else if (cmd_clear) begin
      ag_state        <= AG_IDLE;
      ag_ar_valid     <= 1'b0;
      ag_act_busy     <= {SPAD_ACT_SLOTS{1'b0}};
      ag_wgt_busy     <= {SPAD_WGT_SLOTS{1'b0}};
      ag_act_fill_now <= {SPAD_ACT_SLOTS{1'b0}};
      ag_wgt_fill_now <= {SPAD_WGT_SLOTS{1'b0}};
    end else begin
      ag_act_fill_now <= {SPAD_ACT_SLOTS{1'b0}};
      ag_wgt_fill_now <= {SPAD_WGT_SLOTS{1'b0}};
      ag_act_busy     <= ag_act_busy & ~route_act_fill;
      ag_wgt_busy     <= ag_wgt_busy & ~route_wgt_fill;

      case (ag_state)
        // Latch the command and size one row
        AG_IDLE: begin
          if (rq_pop) begin
            ag_cmd       <= rq_cmd;
            ag_row_addr  <= rq_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W];
            ag_mul_step  <= 4'd0;
            ag_mul_a     <= rq_cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W];
            ag_mul_b     <= {{RCMD_PIXELS_W{1'b0}}, rq_cmd[RCMD_WPP_LSB+:RCMD_WPP_W]};
            ag_row_words <= {ROW_WORDS_W{1'b0}};
            if (rq_cmd[RCMD_KIND_LSB+:RCMD_KIND_W] == RCMD_ACT) begin
              ag_rows_left <= rq_cmd[RCMD_ROWS_LSB+:RCMD_ROWS_W];
              ag_state     <= AG_MUL;
            end else begin
              ag_rows_left <= {{(RCMD_ROWS_W - 1) {1'b0}}, 1'b1};
              if (rq_cmd[RCMD_KIND_LSB+:RCMD_KIND_W] == RCMD_DESC) begin
                ag_row_words <= DESC_WORDS;
              end else begin
                ag_row_words <= {
                  {(ROW_WORDS_W - RCMD_WORDS_W) {1'b0}}, rq_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W]
                };
              end
              ag_state <= AG_WAIT;
            end
          end
        end

        // Multiply pixels by words per pixel with shift and add
        AG_MUL: begin
          if (ag_mul_a[0]) ag_row_words <= ag_row_words + ag_mul_b;
          ag_mul_a    <= ag_mul_a >> 1;
          ag_mul_b    <= ag_mul_b << 1;
          ag_mul_step <= ag_mul_step + 4'd1;
          if (ag_mul_step == MUL_STEPS) ag_state <= AG_WAIT;
        end

        // Wait for the slot token and the store fence
        AG_WAIT: begin
          ag_run_addr <= ag_row_addr;
          ag_run_left <= ag_row_words;
          ag_row_next <= ag_row_addr + {{(AXI_ADDR_W - RCMD_PITCH_W - 3) {1'b0}}, ag_pitch, 3'b000};
          if (ag_start) begin
            if (ag_empty) begin
              if (ag_is_wgt) ag_wgt_fill_now[ag_slot[0]] <= 1'b1;
              else if (!ag_is_desc) ag_act_fill_now[ag_slot] <= 1'b1;
              ag_state <= AG_IDLE;
            end else begin
              if (ag_is_wgt) ag_wgt_busy[ag_slot[0]] <= 1'b1;
              else if (!ag_is_desc) ag_act_busy[ag_slot] <= 1'b1;
              ag_state <= AG_CALC;
            end
          end
        end

        // Size the next burst
        AG_CALC: begin
          ag_len <= ag_len_next;
          ag_len_m1 <= ag_len_next[3:0] - 4'd1;
          ag_run_last <= ({{(ROW_WORDS_W - 5) {1'b0}}, ag_len_next} == ag_run_left);
          ag_cmd_last <= ({{(ROW_WORDS_W - 5) {1'b0}}, ag_len_next} == ag_run_left) &&
                         (ag_rows_left == {{(RCMD_ROWS_W - 1) {1'b0}}, 1'b1});
          ag_state <= AG_ADDR;
        end

        // Issue the burst and step along the run
        AG_ADDR: begin
          if (ag_raise) ag_ar_valid <= 1'b1;
          if (ag_fire) begin
            ag_ar_valid <= 1'b0;
            ag_run_addr <= ag_run_addr + {{(AXI_ADDR_W - 8) {1'b0}}, ag_len, 3'b000};
            ag_run_left <= ag_run_left - {{(ROW_WORDS_W - 5) {1'b0}}, ag_len};
            if (ag_cmd_last) begin
              ag_state <= AG_IDLE;
            end else if (ag_run_last) begin
              ag_rows_left <= ag_rows_left - {{(RCMD_ROWS_W - 1) {1'b0}}, 1'b1};
              ag_row_addr <= ag_row_next;
              ag_run_addr <= ag_row_next;
              ag_run_left <= ag_row_words;
              ag_row_next  <= ag_row_next +
                              {{(AXI_ADDR_W - RCMD_PITCH_W - 3) {1'b0}}, ag_pitch, 3'b000};
              ag_state <= AG_CALC;
            end else begin
              ag_state <= AG_CALC;
            end
          end
        end

        default: ag_state <= AG_IDLE;
      endcase
    end
  end

  // Count outstanding bursts and reserved buffer words
  wire r_burst_end = r_fire && rlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ag_outst    <= {OUTST_W{1'b0}};
      ag_reserved <= {RBUF_LVL_W{1'b0}};
      r_ready_q   <= 1'b0;
    end else if (cmd_clear) begin
      ag_outst    <= {OUTST_W{1'b0}};
      ag_reserved <= {RBUF_LVL_W{1'b0}};
      r_ready_q   <= 1'b1;
    end else begin
      r_ready_q <= 1'b1;
      ag_outst  <= ag_outst + {{(OUTST_W - 1) {1'b0}}, ag_raise} -
                   {{(OUTST_W - 1) {1'b0}}, r_burst_end};
      ag_reserved <= ag_reserved + (ag_raise ? {2'b00, ag_len} : {RBUF_LVL_W{1'b0}}) -
                     {{(RBUF_LVL_W - 1) {1'b0}}, rbuf_pop};
    end
  end

  assign araddr  = ag_run_addr;
  assign arlen   = {4'd0, ag_len_m1};
  assign arvalid = ag_ar_valid;

  // Queue per-command routing information
  wf_fifo #(
      .WIDTH(RCMD_W),
      .DEPTH(4)
  ) u_route_cmd_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(ag_start && !ag_empty),
      .wr_ready(route_cmd_ready),
      .wr_data (ag_cmd),
      .rd_valid(route_cmd_valid),
      .rd_ready(route_cmd_pop),
      .rd_data (route_cmd),
      .level   (route_cmd_level)
  );

  // Queue per-burst beat counts for the router
  wf_fifo #(
      .WIDTH(TAG_FIFO_W),
      .DEPTH(AXI_RD_OUTSTANDING)
  ) u_route_tag_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(ag_raise),
      .wr_ready(route_tag_ready),
      .wr_data ({ag_cmd_last, ag_len_m1}),
      .rd_valid(route_tag_valid),
      .rd_ready(route_tag_pop),
      .rd_data (route_tag),
      .level   (route_tag_level)
  );

  // Queue per-burst command tags for error reports
  wf_fifo #(
      .WIDTH(RCMD_TAG_W),
      .DEPTH(AXI_RD_OUTSTANDING)
  ) u_rtag_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(ag_raise),
      .wr_ready(rtag_ready),
      .wr_data (ag_tag),
      .rd_valid(rtag_valid),
      .rd_ready(r_burst_end),
      .rd_data (rtag),
      .level   (rtag_level)
  );

  // Report error responses
  assign dma_rd_resp_err = r_fire && (rresp != AXI_RESP_OKAY) && rtag_valid;
  assign dma_rd_resp_tag = rtag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_err     <= 1'b0;
      dma_rd_err_tag <= {RCMD_TAG_W{1'b0}};
    end else begin
      dma_rd_err <= r_fire && (rresp != AXI_RESP_OKAY) && rtag_valid && !cmd_clear;
      if (r_fire && (rresp != AXI_RESP_OKAY)) dma_rd_err_tag <= rtag;
    end
  end

  // Keep the earliest error tag of both engines
  wf_dma_stop #(
      .TAG_W(RCMD_TAG_W)
  ) u_stop (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (cmd_clear),
      .rd_err    (dma_rd_resp_err),
      .rd_tag    (dma_rd_resp_tag),
      .wr_err    (dma_wr_resp_err),
      .wr_tag    (dma_wr_resp_tag),
      .stop_valid(rd_stop_valid),
      .stop_tag  (rd_stop_tag)
  );

  // Buffer read data
  wf_sram_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RBUF_DEPTH)
  ) u_rbuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(r_fire),
      .wr_ready(rbuf_wr_ready),
      .wr_data (rdata),
      .rd_valid(rbuf_valid),
      .rd_ready(rbuf_pop),
      .rd_data (rbuf_data),
      .level   (rbuf_level)
  );

  wf_dma_rd_route u_route (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_flush            (cmd_flush),
      .cmd_clear            (cmd_clear),
      .route_cmd_valid      (route_cmd_valid),
      .route_cmd            (route_cmd),
      .route_cmd_pop        (route_cmd_pop),
      .route_tag_valid      (route_tag_valid),
      .route_tag            (route_tag),
      .route_tag_pop        (route_tag_pop),
      .rbuf_valid           (rbuf_valid),
      .rbuf_data            (rbuf_data),
      .rbuf_pop             (rbuf_pop),
      .route_idle           (route_idle),
      .dma_desc_valid       (dma_desc_valid),
      .dma_desc_data        (dma_desc_data),
      .route_act_fill       (route_act_fill),
      .route_act_row        (dma_act_row),
      .route_wgt_fill       (route_wgt_fill),
      .dma_act_wr_valid     (dma_act_wr_valid),
      .dma_act_wr_bank      (dma_act_wr_bank),
      .dma_act_wr_addr      (dma_act_wr_addr),
      .dma_act_wr_data      (dma_act_wr_data),
      .spad_dma_act_wr_ready(spad_dma_act_wr_ready),
      .spad_dma_act_wr_done (spad_dma_act_wr_done),
      .dma_wgt_wr_valid     (dma_wgt_wr_valid),
      .dma_wgt_wr_bank      (dma_wgt_wr_bank),
      .dma_wgt_wr_addr      (dma_wgt_wr_addr),
      .dma_wgt_wr_data      (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready(spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done (spad_dma_wgt_wr_done)
  );

  assign dma_rd_idle = (ag_outst == {OUTST_W{1'b0}}) && (rbuf_level == {RBUF_LVL_W{1'b0}}) &&
                       route_idle;

endmodule
