// Post-processor

module wf_post (
    clk,
    rst_n,
    cmd_flush,
    cmd_clear,
    post_idle,
    opf_pass_valid,
    opf_pass,
    post_pass_ready,
    arr_drain_valid,
    arr_drain_data,
    post_drain_ack,
    post_wr_valid,
    post_wr_addr,
    post_wr_data,
    spad_post_wr_ready,
    spad_post_wr_done,
    tok_act_use,
    tok_act_full,
    post_act_fill,
    post_act_rows,
    post_layer_done,
    post_layer_done_tag,
    post_stat_wait_slot
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHANNELS = NPU_ROWS;
  localparam integer PIXELS = NPU_COLS * 2;
  localparam integer VALUE_W = 16;
  localparam integer PARAM_W = SPAD_WORD_W;
  localparam integer SCALE_LSB = 32;
  localparam integer COL_W = 3;
  localparam integer BANK_W = 3;
  localparam integer AW = SPAD_ACT_AW;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_LEVEL_W = 3;
  localparam integer QUEUE_SLICE_W = 32;
  localparam integer QUEUE_SLICES = (PASS_W + QUEUE_SLICE_W - 1) / QUEUE_SLICE_W;
  localparam integer BYTE_W = 8;
  localparam integer SELECT_BYTES = NPU_ACC_W / BYTE_W;
  localparam integer INFLIGHT_W = 5;
  localparam [PASS_NF_W-1:0] HALF_GROUP = 4;

  // The lanes deliver at s11 and the addresses at s4.
  localparam integer LANE_DEPTH = 11;
  localparam integer TAIL_DEPTH = 2;
  localparam integer LOC_DEPTH = 9;

  // Control word fields
  localparam integer CTL_VALID = 0;
  localparam integer CTL_PIXEL = 1;
  localparam integer CTL_WRITE = 2;
  localparam integer CTL_FIRST = 3;
  localparam integer CTL_LAST = 4;
  localparam integer CTL_FILL = 5;
  localparam integer CTL_LAYER_LAST = 6;
  localparam integer CTL_OUT16 = 7;
  localparam integer CTL_RELU = 8;
  localparam integer CTL_POOL = 9;
  localparam integer CTL_SLOT_LSB = 10;
  localparam integer CTL_TAG_LSB = CTL_SLOT_LSB + PASS_OUT_SLOT_W;
  localparam integer CTL_NF_LSB = CTL_TAG_LSB + PASS_TAG_W;
  localparam integer CTL_ROWS_LSB = CTL_NF_LSB + PASS_NF_W;
  localparam integer CTL_W = CTL_ROWS_LSB + POST_ROWS_W;
  localparam integer LOC_W = BANK_W + 2 * AW;

  input wire clk;
  input wire rst_n;
  input wire cmd_flush;
  input wire cmd_clear;
  output wire post_idle;
  input wire opf_pass_valid;
  input wire [PASS_W-1:0] opf_pass;
  output wire post_pass_ready;
  input wire arr_drain_valid;
  input wire [NPU_DRAIN_W-1:0] arr_drain_data;
  output wire post_drain_ack;
  output wire [SPAD_ACT_BANKS-1:0] post_wr_valid;
  output wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] post_wr_addr;
  output wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] post_wr_data;
  input wire [SPAD_ACT_BANKS-1:0] spad_post_wr_ready;
  input wire [SPAD_ACT_BANKS-1:0] spad_post_wr_done;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  output wire [SPAD_ACT_SLOTS-1:0] post_act_fill;
  output wire [SPAD_ACT_SLOTS*POST_ROWS_W-1:0] post_act_rows;
  output wire post_layer_done;
  output wire [NPU_TAG_W-1:0] post_layer_done_tag;
  output wire post_stat_wait_slot;

  wire post_advance;

  // Queue pass records
  // The record is split over narrow FIFOs that move in step, so each read
  // pointer drives only its own slice of the head multiplexer. Slice 0
  // provides the handshake and level for the whole queue.
  wire head_valid;
  wire head_pop;
  wire [PASS_W-1:0] head;
  wire [FIFO_LEVEL_W-1:0] head_level;
  wire [QUEUE_SLICES-1:0] slice_wr_ready;
  wire [QUEUE_SLICES-1:0] slice_rd_valid;
  wire [QUEUE_SLICES*FIFO_LEVEL_W-1:0] slice_level;

  genvar slice;
  generate
    for (slice = 0; slice < QUEUE_SLICES; slice = slice + 1) begin : g_queue
      localparam integer LOW = slice * QUEUE_SLICE_W;
      localparam integer WIDTH = (PASS_W - LOW < QUEUE_SLICE_W) ? (PASS_W - LOW) : QUEUE_SLICE_W;

      wf_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(FIFO_DEPTH)
      ) u_pass_fifo (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr     (cmd_clear),
          .wr_valid(opf_pass_valid),
          .wr_ready(slice_wr_ready[slice]),
          .wr_data (opf_pass[LOW+:WIDTH]),
          .rd_valid(slice_rd_valid[slice]),
          .rd_ready(head_pop),
          .rd_data (head[LOW+:WIDTH]),
          .level   (slice_level[slice*FIFO_LEVEL_W+:FIFO_LEVEL_W])
      );
    end
  endgenerate

  assign post_pass_ready = slice_wr_ready[0];
  assign head_valid = slice_rd_valid[0];
  assign head_level = slice_level[0+:FIFO_LEVEL_W];

  wire head_out16 = head[PASS_OUT16_LSB];
  wire head_relu = head[PASS_RELU_LSB];
  wire head_pool = head[PASS_POOL_LSB];
  wire head_out_s2 = head[PASS_OUT_S2_LSB];
  wire head_fill = head[PASS_FILL_LSB];
  wire head_layer_last = head[PASS_LAYER_LAST_LSB];
  wire [PASS_OUT_NG_W-1:0] head_ng = head[PASS_OUT_NG_LSB+:PASS_OUT_NG_W];
  wire [PASS_OUT_RW_W-1:0] head_rw = head[PASS_OUT_RW_LSB+:PASS_OUT_RW_W];
  wire [PASS_Y_W-1:0] head_y = head[PASS_Y_LSB+:PASS_Y_W];
  wire [PASS_X0_W-1:0] head_x0 = head[PASS_X0_LSB+:PASS_X0_W];
  wire [PASS_NROWS_W-1:0] head_nrows = head[PASS_NROWS_LSB+:PASS_NROWS_W];
  wire [PASS_NCOLS_W-1:0] head_ncols = head[PASS_NCOLS_LSB+:PASS_NCOLS_W];
  wire [PASS_F0_W-1:0] head_f0 = head[PASS_F0_LSB+:PASS_F0_W];
  wire [PASS_NF_W-1:0] head_nf = head[PASS_NF_LSB+:PASS_NF_W];
  wire [PASS_OUT_SLOT_W-1:0] head_slot = head[PASS_OUT_SLOT_LSB+:PASS_OUT_SLOT_W];
  wire [PASS_OUT_TICKET_W-1:0] head_ticket = head[PASS_OUT_TICKET_LSB+:PASS_OUT_TICKET_W];
  wire [PASS_OUT_ROW0_W-1:0] head_row0 = head[PASS_OUT_ROW0_LSB+:PASS_OUT_ROW0_W];
  wire [PASS_TAG_W-1:0] head_tag = head[PASS_TAG_LSB+:PASS_TAG_W];
  wire [PASS_PARAMS_W-1:0] head_params = head[PASS_PARAMS_LSB+:PASS_PARAMS_W];

  wire [PASS_OUT_W_W-1:0] head_out_w = head[PASS_OUT_W_LSB+:PASS_OUT_W_W];
  wire [PASS_OUT_C_W-1:0] head_out_c = head[PASS_OUT_C_LSB+:PASS_OUT_C_W];

  // Map height and words per pixel are not needed to place a
  // pixel. Every pass checks the slot token, so the claim flag is redundant.
  /* verilator lint_off UNUSEDSIGNAL */
  wire head_unused = &{
    1'b0,
    head[PASS_OUT_WPP_LSB+:PASS_OUT_WPP_W],
    head[PASS_OUT_H_LSB+:PASS_OUT_H_W],
    head[PASS_CLAIM_LSB],
    head_level,
    slice_wr_ready,
    slice_rd_valid,
    slice_level
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue pixels
  wire seq_emit;
  wire seq_pixel;
  wire seq_write;
  wire seq_first;
  wire seq_last;
  wire [COL_W-1:0] seq_col;
  wire seq_row;
  wire [CHANNELS*SELECT_BYTES*COL_W-1:0] seq_col_copy;
  wire [CHANNELS*SELECT_BYTES-1:0] seq_row_copy;
  wire seq_busy;

  wf_post_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_flush          (cmd_flush),
      .cmd_clear          (cmd_clear),
      .seq_advance        (post_advance),
      .seq_head_valid     (head_valid),
      .seq_head_pool      (head_pool),
      .seq_head_nrows     (head_nrows),
      .seq_head_ncols     (head_ncols),
      .seq_head_slot      (head_slot),
      .seq_head_ticket    (head_ticket),
      .tok_act_use        (tok_act_use),
      .tok_act_full       (tok_act_full),
      .arr_drain_valid    (arr_drain_valid),
      .seq_emit           (seq_emit),
      .seq_pixel          (seq_pixel),
      .seq_write          (seq_write),
      .seq_first          (seq_first),
      .seq_last           (seq_last),
      .seq_col            (seq_col),
      .seq_row            (seq_row),
      .seq_col_copy       (seq_col_copy),
      .seq_row_copy       (seq_row_copy),
      .seq_busy           (seq_busy),
      .post_drain_ack     (post_drain_ack),
      .post_stat_wait_slot(post_stat_wait_slot)
  );

  assign head_pop = seq_emit & seq_last;

  // Requantize eight channels side by side
  wire [CHANNELS*VALUE_W-1:0] lane_value;

  genvar lane;
  genvar byte_index;
  generate
    for (lane = 0; lane < CHANNELS; lane = lane + 1) begin : g_lane
      wire [PIXELS*NPU_ACC_W-1:0] lane_drain = arr_drain_data[lane*PIXELS*NPU_ACC_W+:PIXELS*NPU_ACC_W];
      wire [PARAM_W-1:0] lane_param = head_params[lane*PARAM_W+:PARAM_W];
      wire [NPU_ACC_W-1:0] lane_acc;

      // Pick the pixel one byte at a time
      for (byte_index = 0; byte_index < SELECT_BYTES; byte_index = byte_index + 1) begin : g_byte
        localparam integer COPY = lane * SELECT_BYTES + byte_index;
        localparam integer OFFSET = byte_index * BYTE_W;
        wire [COL_W:0] pixel_index = {seq_col_copy[COPY*COL_W+:COL_W], seq_row_copy[COPY]};

        assign lane_acc[OFFSET+:BYTE_W] = lane_drain[pixel_index*NPU_ACC_W+OFFSET+:BYTE_W];
      end

      // Stop the lane clock on a stall
      // The lane has no enables of its own, so the registered stall reaches
      // its flops only through this gate.
      wire lane_clk;

      wf_clk_gate u_lane_gate (
          .clk    (clk),
          .en     (post_advance),
          .test_en(1'b0),
          .gclk   (lane_clk)
      );

      wf_post_rq u_rq (
          .clk     (lane_clk),
          .rq_acc  (lane_acc),
          .rq_bias (lane_param[0+:NPU_ACC_W]),
          .rq_scale(lane_param[SCALE_LSB+:NPU_ACC_W]),
          .rq_value(lane_value[lane*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  // Count the stored rows a pass completes
  // A row pair is complete after the last column block of the last filter
  // group, which only the last weight tile of the row tile holds. A pooled
  // pair gives one row and a single pooled row gives none.
  wire [PASS_OUT_C_W-1:0] head_f_end = head_f0 + {{(PASS_OUT_C_W - PASS_NF_W) {1'b0}}, head_nf};
  wire [PASS_OUT_W_W:0] head_x_end = {1'b0, head_x0} + {{(PASS_OUT_W_W + 1 - PASS_NCOLS_W) {1'b0}}, head_ncols};
  wire head_pair_done = (head_f_end == head_out_c) & (head_x_end >= {1'b0, head_out_w});
  wire head_two_rows = (head_nrows == 2'd2);
  wire [POST_ROWS_W-1:0] head_rows = ~head_pair_done ? {POST_ROWS_W{1'b0}} :
      (head_pool ? {1'b0, head_two_rows} : head_nrows);

  // Carry the pixel controls beside the lanes
  wire [CTL_W-1:0] ctl_s0;
  wire [CTL_W-1:0] ctl_s11;
  wire [CTL_W-1:0] ctl_s13;

  assign ctl_s0[CTL_VALID] = seq_emit;
  assign ctl_s0[CTL_PIXEL] = seq_pixel;
  assign ctl_s0[CTL_WRITE] = seq_write;
  assign ctl_s0[CTL_FIRST] = seq_first;
  assign ctl_s0[CTL_LAST] = seq_last;
  assign ctl_s0[CTL_FILL] = head_fill;
  assign ctl_s0[CTL_LAYER_LAST] = head_layer_last;
  assign ctl_s0[CTL_OUT16] = head_out16;
  assign ctl_s0[CTL_RELU] = head_relu;
  assign ctl_s0[CTL_POOL] = head_pool;
  assign ctl_s0[CTL_SLOT_LSB+:PASS_OUT_SLOT_W] = head_slot;
  assign ctl_s0[CTL_TAG_LSB+:PASS_TAG_W] = head_tag;
  assign ctl_s0[CTL_NF_LSB+:PASS_NF_W] = head_nf;
  assign ctl_s0[CTL_ROWS_LSB+:POST_ROWS_W] = head_rows;

  wf_post_pipe #(
      .WIDTH(CTL_W),
      .DEPTH(LANE_DEPTH)
  ) u_ctl_lane (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .advance (post_advance),
      .pipe_in (ctl_s0),
      .pipe_out(ctl_s11)
  );

  wf_post_pipe #(
      .WIDTH(CTL_W),
      .DEPTH(TAIL_DEPTH)
  ) u_ctl_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .advance (post_advance),
      .pipe_in (ctl_s11),
      .pipe_out(ctl_s13)
  );

  // Form output addresses
  wire [BANK_W-1:0] loc_bank_s4;
  wire [AW-1:0] loc_word0_s4;
  wire [AW-1:0] loc_word1_s4;
  wire [LOC_W-1:0] loc_s13;

  wire addr_clk;

  wf_clk_gate u_addr_gate (
      .clk    (clk),
      .en     (post_advance),
      .test_en(1'b0),
      .gclk   (addr_clk)
  );

  wf_post_addr u_addr (
      .clk        (addr_clk),
      .addr_out16 (head_out16),
      .addr_pool  (head_pool),
      .addr_out_s2(head_out_s2),
      .addr_slot  (head_slot),
      .addr_y     (head_y),
      .addr_row0  (head_row0),
      .addr_x0    (head_x0),
      .addr_f0    (head_f0),
      .addr_ng    (head_ng),
      .addr_rw    (head_rw),
      .addr_col   (seq_col),
      .addr_row   (seq_row),
      .addr_bank  (loc_bank_s4),
      .addr_word0 (loc_word0_s4),
      .addr_word1 (loc_word1_s4)
  );

  wf_post_pipe #(
      .WIDTH(LOC_W),
      .DEPTH(LOC_DEPTH)
  ) u_loc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .advance (post_advance),
      .pipe_in ({loc_bank_s4, loc_word1_s4, loc_word0_s4}),
      .pipe_out(loc_s13)
  );

  // Clamp, ReLU and pool
  wire [CHANNELS*VALUE_W-1:0] pool_result;

  wf_post_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .pool_clear  (cmd_clear),
      .pool_advance(post_advance),
      .pool_value  (lane_value),
      .pool_out16  (ctl_s11[CTL_OUT16]),
      .pool_relu   (ctl_s11[CTL_RELU]),
      .pool_nf     (ctl_s11[CTL_NF_LSB+:PASS_NF_W]),
      .pool_take   (ctl_s11[CTL_VALID] & ctl_s11[CTL_PIXEL]),
      .pool_enable (ctl_s11[CTL_POOL]),
      .pool_first  (ctl_s11[CTL_FIRST]),
      .pool_result (pool_result)
  );

  // Write the words and report completion
  // An INT16 pass with four channels or fewer has no second word, because
  // word F0/4 + 1 would lie beyond the pixel.
  wire out_two = ctl_s13[CTL_OUT16] & (ctl_s13[CTL_NF_LSB+:PASS_NF_W] > HALF_GROUP);
  wire out_retire;
  wire out_busy;

  wf_post_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_clear          (cmd_clear),
      .out_valid          (ctl_s13[CTL_VALID]),
      .out_write          (ctl_s13[CTL_WRITE]),
      .out_last           (ctl_s13[CTL_LAST]),
      .out_fill           (ctl_s13[CTL_FILL]),
      .out_layer_last     (ctl_s13[CTL_LAYER_LAST]),
      .out_rows           (ctl_s13[CTL_ROWS_LSB+:POST_ROWS_W]),
      .out_slot           (ctl_s13[CTL_SLOT_LSB+:PASS_OUT_SLOT_W]),
      .out_tag            (ctl_s13[CTL_TAG_LSB+:PASS_TAG_W]),
      .out_out16          (ctl_s13[CTL_OUT16]),
      .out_two            (out_two),
      .out_value          (pool_result),
      .out_bank           (loc_s13[2*AW+:BANK_W]),
      .out_word0          (loc_s13[0+:AW]),
      .out_word1          (loc_s13[AW+:AW]),
      .out_advance        (post_advance),
      .out_retire         (out_retire),
      .out_busy           (out_busy),
      .post_wr_valid      (post_wr_valid),
      .post_wr_addr       (post_wr_addr),
      .post_wr_data       (post_wr_data),
      .spad_post_wr_ready (spad_post_wr_ready),
      .spad_post_wr_done  (spad_post_wr_done),
      .post_act_fill      (post_act_fill),
      .post_act_rows      (post_act_rows),
      .post_layer_done    (post_layer_done),
      .post_layer_done_tag(post_layer_done_tag)
  );

  // Count pixels in flight
  reg [INFLIGHT_W-1:0] post_inflight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) post_inflight <= {INFLIGHT_W{1'b0}};
    else if (cmd_clear) post_inflight <= {INFLIGHT_W{1'b0}};
    else
      post_inflight <= post_inflight + {{(INFLIGHT_W - 1) {1'b0}}, seq_emit} - {{(INFLIGHT_W - 1) {1'b0}}, out_retire};
  end

  assign post_idle = ~seq_busy & (post_inflight == {INFLIGHT_W{1'b0}}) & ~out_busy;

endmodule
