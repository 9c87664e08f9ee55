// Store fence proof harness

module wf_cmd_fence_formal (
    clk,
    in_try,
    in_ctx,
    entry_free,
    entry_settled,
    rd_ready,
    wr_ready,
    cmp_ready,
    tok_act_use,
    store_step,
    track_en
);

  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"

  input wire clk;
  input wire in_try;
  input wire [LCTX_W-1:0] in_ctx;
  input wire [1:0] entry_free;
  input wire [1:0] entry_settled;
  input wire rd_ready;
  input wire wr_ready;
  input wire cmp_ready;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire store_step;
  input wire track_en;

  // Start in reset, then run without flush, clear or errors
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  wire rst_n = !formal_init;

  // Offer small layers that pass the descriptor check, with rows that do not overlap
  wire [9:0] ctx_in_w = in_ctx[LCTX_IN_W_LSB+:LCTX_IN_W_W];
  wire [9:0] ctx_in_h = in_ctx[LCTX_IN_H_LSB+:LCTX_IN_H_W];
  wire [9:0] ctx_out_h = in_ctx[LCTX_OUT_H_LSB+:LCTX_OUT_H_W];
  wire [9:0] ctx_st_w = in_ctx[LCTX_ST_W_LSB+:LCTX_ST_W_W];
  wire [10:0] ctx_in_wpp = in_ctx[LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W];
  wire [10:0] ctx_out_wpp = in_ctx[LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W];
  wire [31:0] ctx_in_addr = in_ctx[LCTX_IN_ADDR_LSB+:LCTX_IN_ADDR_W];
  wire [31:0] ctx_out_addr = in_ctx[LCTX_OUT_ADDR_LSB+:LCTX_OUT_ADDR_W];
  wire [11:0] ctx_in_pitch = in_ctx[LCTX_IN_PITCH_LSB+:LCTX_IN_PITCH_W];
  wire [11:0] ctx_out_pitch = in_ctx[LCTX_OUT_PITCH_LSB+:LCTX_OUT_PITCH_W];
  wire [7:0] ctx_out_pix = in_ctx[LCTX_OUT_PIX_LSB+:LCTX_OUT_PIX_W];
  wire [13:0] ctx_group_words = in_ctx[LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W];
  wire [10:0] ctx_ngroups = in_ctx[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W];
  wire [7:0] ctx_tile_rows = in_ctx[LCTX_TILE_ROWS_LSB+:LCTX_TILE_ROWS_W];
  wire [7:0] ctx_tile_groups = in_ctx[LCTX_TILE_GROUPS_LSB+:LCTX_TILE_GROUPS_W];
  wire [2:0] ctx_kh = in_ctx[LCTX_KH_LSB+:LCTX_KH_W];
  wire [1:0] ctx_pad_t = in_ctx[LCTX_PAD_T_LSB+:LCTX_PAD_T_W];

  always @(*) begin
    if (in_try) begin
      assume (ctx_in_w >= 10'd1 && ctx_in_w <= 10'd3);
      assume (ctx_in_h >= 10'd1 && ctx_in_h <= 10'd4);
      assume (ctx_out_h >= 10'd1 && ctx_out_h <= 10'd4);
      assume (ctx_st_w >= 10'd1 && ctx_st_w <= 10'd3);
      assume (ctx_in_wpp >= 11'd1 && ctx_in_wpp <= 11'd2);
      assume (ctx_out_wpp >= 11'd1 && ctx_out_wpp <= 11'd2);
      assume (ctx_out_pix >= ctx_out_wpp[7:0] && ctx_out_pix <= 8'd4);
      assume (ctx_in_pitch >= ctx_in_w * ctx_in_wpp && ctx_in_pitch <= 12'd8);
      assume (ctx_out_pitch >= (ctx_st_w - 10'd1) * ctx_out_pix + ctx_out_wpp &&
              ctx_out_pitch <= 12'd16);
      assume (ctx_in_addr[31:12] == 20'd0 && ctx_in_addr[2:0] == 3'd0);
      assume (ctx_out_addr[31:12] == 20'd0 && ctx_out_addr[2:0] == 3'd0);
      assume (ctx_group_words >= 14'd1 && ctx_group_words <= 14'd4);
      assume (ctx_ngroups >= 11'd1 && ctx_ngroups <= 11'd2);
      assume (ctx_tile_rows >= 8'd1 && ctx_tile_rows <= 8'd2);
      assume (ctx_tile_groups >= 8'd1 && ctx_tile_groups <= 8'd2);
      assume (ctx_kh >= 3'd1 && ctx_kh <= 3'd3);
      assume (ctx_pad_t <= 2'd1);
    end
  end

  // Hold a layer until it is taken
  reg              in_valid;
  reg [LCTX_W-1:0] in_held;
  wire             in_ready;
  always @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else if (!in_valid || in_ready) in_valid <= in_try;
    if (!in_valid || in_ready) in_held <= in_ctx;
  end

  // Count stores sent and complete them in order, one at a time
  wire              rd_valid;
  wire [RCMD_W-1:0] rd_cmd;
  wire              wr_valid;
  wire [WCMD_W-1:0] wr_cmd;
  reg  [       7:0] stores_sent;
  reg  [       7:0] stores_done;
  wire              store_fire = wr_valid && wr_ready;
  always @(posedge clk) begin
    if (!rst_n) begin
      stores_sent <= 8'd0;
      stores_done <= 8'd0;
    end else begin
      if (store_fire) stores_sent <= stores_sent + 8'd1;
      if (store_step && stores_done != stores_sent) stores_done <= stores_done + 8'd1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  wf_cmd_seq u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clr          (1'b0),
      .flush        (1'b0),
      .err_valid    (1'b0),
      .err_tag      (4'd0),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_ctx       (in_held),
      .entry_free   (entry_free),
      .entry_settled(entry_settled),
      .start_valid  (),
      .rd_valid     (rd_valid),
      .rd_cmd       (rd_cmd),
      .rd_ready     (rd_ready),
      .wr_valid     (wr_valid),
      .wr_cmd       (wr_cmd),
      .wr_last      (),
      .wr_ready     (wr_ready),
      .cmp_valid    (),
      .cmp_cmd      (),
      .cmp_ready    (cmp_ready),
      .tok_act_use  (tok_act_use),
      .stores_done  (stores_done),
      .busy         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wf_cmd_fence_props u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_cmd     (rd_cmd),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_cmd     (wr_cmd),
      .stores_done(stores_done),
      .track_en   (track_en)
  );

endmodule
