// Post-processor output writes and completion

module wf_post_out (
    clk,
    rst_n,
    cmd_clear,
    out_valid,
    out_write,
    out_last,
    out_fill,
    out_layer_last,
    out_rows,
    out_slot,
    out_tag,
    out_out16,
    out_two,
    out_value,
    out_bank,
    out_word0,
    out_word1,
    out_advance,
    out_retire,
    out_busy,
    post_wr_valid,
    post_wr_addr,
    post_wr_data,
    spad_post_wr_ready,
    spad_post_wr_done,
    post_act_fill,
    post_act_rows,
    post_layer_done,
    post_layer_done_tag
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHANNELS = NPU_ROWS;
  localparam integer VALUE_W = 16;
  localparam integer BYTE_W = 8;
  localparam integer HALF = CHANNELS / 2;
  localparam integer BANKS = SPAD_ACT_BANKS;
  localparam integer BANK_W = 3;
  localparam integer AW = SPAD_ACT_AW;
  localparam integer DW = SPAD_WORD_W;

  // Counters cover twice the queue depth, so the sign of a difference tells
  // whether a bank has caught up.
  localparam integer COUNT_W = $clog2(SPAD_WQ_DEPTH) + 3;
  localparam integer MARK_DEPTH = 4;
  localparam integer MARK_LEVEL_W = 3;
  localparam integer MARK_W = BANKS * COUNT_W + POST_ROWS_W + PASS_OUT_SLOT_W + PASS_TAG_W + 2;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire out_valid;
  input wire out_write;
  input wire out_last;
  input wire out_fill;
  input wire out_layer_last;
  input wire [POST_ROWS_W-1:0] out_rows;
  input wire [PASS_OUT_SLOT_W-1:0] out_slot;
  input wire [PASS_TAG_W-1:0] out_tag;
  input wire out_out16;
  input wire out_two;
  input wire [CHANNELS*VALUE_W-1:0] out_value;
  input wire [BANK_W-1:0] out_bank;
  input wire [AW-1:0] out_word0;
  input wire [AW-1:0] out_word1;
  output wire out_advance;
  output wire out_retire;
  output wire out_busy;
  output wire [BANKS-1:0] post_wr_valid;
  output wire [BANKS*AW-1:0] post_wr_addr;
  output wire [BANKS*DW-1:0] post_wr_data;
  input wire [BANKS-1:0] spad_post_wr_ready;
  input wire [BANKS-1:0] spad_post_wr_done;
  output reg [SPAD_ACT_SLOTS-1:0] post_act_fill;
  output reg [SPAD_ACT_SLOTS*POST_ROWS_W-1:0] post_act_rows;
  output reg post_layer_done;
  output reg [NPU_TAG_W-1:0] post_layer_done_tag;

  // Pack the words of one pixel
  reg [DW-1:0] pack_low;
  reg [DW-1:0] pack_high;
  integer ch;

  always @(*) begin
    pack_low  = {DW{1'b0}};
    pack_high = {DW{1'b0}};
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin
      if (!out_out16) pack_low[ch*BYTE_W+:BYTE_W] = out_value[ch*VALUE_W+:BYTE_W];
    end
    for (ch = 0; ch < HALF; ch = ch + 1) begin
      if (out_out16) begin
        pack_low[ch*VALUE_W+:VALUE_W]  = out_value[ch*VALUE_W+:VALUE_W];
        pack_high[ch*VALUE_W+:VALUE_W] = out_value[(ch+HALF)*VALUE_W+:VALUE_W];
      end
    end
  end

  // Catch one pixel behind a stalled write stage
  // The pipeline enable is this flop, so a stall reaches the pipeline one
  // cycle late and the pixel that still arrives waits here. The write stage
  // takes it first when it frees, so writes keep the order and the cycles of
  // a combinational stall.
  localparam integer SKID_W = POST_ROWS_W + PASS_OUT_SLOT_W + PASS_TAG_W + BANK_W + 2 * AW + 2 * DW + 6;

  wire [SKID_W-1:0] skid_in = {
    out_valid,
    out_valid & out_write,
    out_valid & out_write & out_two,
    out_last,
    out_fill,
    out_layer_last,
    out_rows,
    out_slot,
    out_tag,
    out_bank,
    out_word0,
    out_word1,
    pack_low,
    pack_high
  };

  reg skid_valid;
  reg [SKID_W-1:0] skid_data;
  wire out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) skid_valid <= 1'b0;
    else if (cmd_clear) skid_valid <= 1'b0;
    else skid_valid <= ~out_free & (skid_valid | out_valid);
  end

  always @(posedge clk) begin
    if (!skid_valid) skid_data <= skid_in;
  end

  assign out_advance = ~skid_valid;

  // Hold one pixel until its banks accept it
  // Each bank queue takes its word on its own ready, so a word that has
  // gone is dropped while the other one waits.
  wire [SKID_W-1:0] stage_in = skid_valid ? skid_data : skid_in;

  reg out_valid_s14;
  reg out_need0_s14;
  reg out_need1_s14;
  reg out_last_s14;
  reg out_fill_s14;
  reg out_layer_last_s14;
  reg [POST_ROWS_W-1:0] out_rows_s14;
  reg [PASS_OUT_SLOT_W-1:0] out_slot_s14;
  reg [PASS_TAG_W-1:0] out_tag_s14;
  reg [BANK_W-1:0] out_bank_s14;
  reg [AW-1:0] out_word0_s14;
  reg [AW-1:0] out_word1_s14;
  reg [DW-1:0] out_data0_s14;
  reg [DW-1:0] out_data1_s14;

  wire [BANK_W-1:0] out_bank1 = out_bank_s14 + 1'b1;
  wire [BANKS-1:0] out_bank0_hot = {{(BANKS - 1) {1'b0}}, 1'b1} << out_bank_s14;
  wire [BANKS-1:0] out_bank1_hot = {{(BANKS - 1) {1'b0}}, 1'b1} << out_bank1;
  wire out_wait0 = out_need0_s14 & ~(|(out_bank0_hot & spad_post_wr_ready));
  wire out_wait1 = out_need1_s14 & ~(|(out_bank1_hot & spad_post_wr_ready));

  wire out_mark = out_last_s14 & (out_fill_s14 | out_layer_last_s14 | (|out_rows_s14));
  wire mark_ready;
  wire out_hold = out_valid_s14 & (out_wait0 | out_wait1 | (out_mark & ~mark_ready));

  assign out_free   = ~out_hold;
  assign out_retire = out_valid_s14 & ~out_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s14      <= 1'b0;
      out_need0_s14      <= 1'b0;
      out_need1_s14      <= 1'b0;
      out_last_s14       <= 1'b0;
      out_fill_s14       <= 1'b0;
      out_layer_last_s14 <= 1'b0;
      out_rows_s14       <= {POST_ROWS_W{1'b0}};
      out_slot_s14       <= {PASS_OUT_SLOT_W{1'b0}};
      out_tag_s14        <= {PASS_TAG_W{1'b0}};
    end else if (cmd_clear) begin
      out_valid_s14 <= 1'b0;
      out_need0_s14 <= 1'b0;
      out_need1_s14 <= 1'b0;
    end else if (out_free) begin
      {out_valid_s14, out_need0_s14, out_need1_s14, out_last_s14, out_fill_s14, out_layer_last_s14,
       out_rows_s14, out_slot_s14, out_tag_s14} <=
          stage_in[SKID_W-1-:POST_ROWS_W+PASS_OUT_SLOT_W+PASS_TAG_W+6];
    end else begin
      out_need0_s14 <= out_wait0;
      out_need1_s14 <= out_wait1;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      {out_bank_s14, out_word0_s14, out_word1_s14, out_data0_s14, out_data1_s14} <=
          stage_in[BANK_W+2*AW+2*DW-1:0];
    end
  end

  // Steer the words to their banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire second = out_need1_s14 & out_bank1_hot[bank];
      assign post_wr_valid[bank] = (out_need0_s14 & out_bank0_hot[bank]) | second;
      assign post_wr_addr[bank*AW+:AW] = second ? out_word1_s14 : out_word0_s14;
      assign post_wr_data[bank*DW+:DW] = second ? out_data1_s14 : out_data0_s14;
    end
  endgenerate

  // Count words pushed and done per bank
  // A bank completes its writes in order, but banks do not complete in
  // step, so a mark waits for every bank to reach its own count.
  wire [BANKS-1:0] out_pushes = post_wr_valid & spad_post_wr_ready;
  wire [BANKS*COUNT_W-1:0] out_pushed_next;
  wire [BANKS-1:0] out_reached;
  wire [BANKS-1:0] out_pending;
  wire mark_valid;
  wire mark_pop;
  wire [MARK_W-1:0] mark_data;
  wire [BANKS*COUNT_W-1:0] mark_target = mark_data[MARK_W-1-:BANKS*COUNT_W];
  wire [POST_ROWS_W-1:0] mark_rows = mark_data[PASS_OUT_SLOT_W+PASS_TAG_W+2+:POST_ROWS_W];
  wire [PASS_OUT_SLOT_W-1:0] mark_slot = mark_data[PASS_TAG_W+2+:PASS_OUT_SLOT_W];
  wire [PASS_TAG_W-1:0] mark_tag = mark_data[2+:PASS_TAG_W];
  wire mark_fill = mark_data[1];
  wire mark_layer_last = mark_data[0];

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_count
      reg  [COUNT_W-1:0] pushed;
      reg  [COUNT_W-1:0] done;
      wire [COUNT_W-1:0] distance = done - mark_target[bank*COUNT_W+:COUNT_W];

      assign out_pushed_next[bank*COUNT_W+:COUNT_W] = pushed + {{(COUNT_W - 1) {1'b0}}, out_pushes[bank]};
      assign out_reached[bank] = ~distance[COUNT_W-1];
      assign out_pending[bank] = (pushed != done);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pushed <= {COUNT_W{1'b0}};
          done   <= {COUNT_W{1'b0}};
        end else if (cmd_clear) begin
          pushed <= {COUNT_W{1'b0}};
          done   <= {COUNT_W{1'b0}};
        end else begin
          pushed <= out_pushed_next[bank*COUNT_W+:COUNT_W];
          done   <= done + {{(COUNT_W - 1) {1'b0}}, spad_post_wr_done[bank]};
        end
      end
    end
  endgenerate

  // Queue completion marks
  wire mark_push = out_retire & out_mark;
  wire [MARK_W-1:0] mark_in = {
    out_pushed_next, out_rows_s14, out_slot_s14, out_tag_s14, out_fill_s14, out_layer_last_s14
  };

  // The FIFO ready already covers the full case
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MARK_LEVEL_W-1:0] mark_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wf_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(mark_push),
      .wr_ready(mark_ready),
      .wr_data (mark_in),
      .rd_valid(mark_valid),
      .rd_ready(mark_pop),
      .rd_data (mark_data),
      .level   (mark_level)
  );

  // Release marks whose banks have caught up
  assign mark_pop = mark_valid & (&out_reached);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_act_fill       <= {SPAD_ACT_SLOTS{1'b0}};
      post_act_rows       <= {(SPAD_ACT_SLOTS * POST_ROWS_W) {1'b0}};
      post_layer_done     <= 1'b0;
      post_layer_done_tag <= {NPU_TAG_W{1'b0}};
    end else if (cmd_clear) begin
      post_act_fill   <= {SPAD_ACT_SLOTS{1'b0}};
      post_act_rows   <= {(SPAD_ACT_SLOTS * POST_ROWS_W) {1'b0}};
      post_layer_done <= 1'b0;
    end else begin
      post_act_fill   <= (mark_pop & mark_fill) ? ({{(SPAD_ACT_SLOTS - 1) {1'b0}}, 1'b1} << mark_slot) : {SPAD_ACT_SLOTS{1'b0}};
      post_act_rows   <= mark_pop ? ({{(SPAD_ACT_SLOTS * POST_ROWS_W - POST_ROWS_W) {1'b0}}, mark_rows}
                                     << (mark_slot * POST_ROWS_W)) :
                                    {(SPAD_ACT_SLOTS * POST_ROWS_W) {1'b0}};
      post_layer_done <= mark_pop & mark_layer_last;
      if (mark_pop) post_layer_done_tag <= mark_tag;
    end
  end

  assign out_busy = skid_valid | out_valid_s14 | mark_valid | (|out_pending);

endmodule
