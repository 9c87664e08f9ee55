// Store fence proof harness

module wf_cmd_fence_formal (
    clk,
    in_try,
    in_op,
    in_flags,
    in_kh,
    in_pad_t,
    in_in_w,
    in_in_h,
    in_out_h,
    in_st_w,
    in_in_wpp,
    in_out_wpp,
    in_ng,
    in_rw,
    in_group_words,
    in_ngroups,
    in_tile_rows,
    in_tile_groups,
    in_slots,
    in_dbl,
    in_in_addr,
    in_wgt_addr,
    in_out_addr,
    in_in_pitch,
    in_out_pitch,
    in_out_pix,
    in_tag,
    entry_free,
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
  input wire [1:0] in_op;
  input wire [8:0] in_flags;
  input wire [1:0] in_kh;
  input wire in_pad_t;
  input wire [1:0] in_in_w;
  input wire [2:0] in_in_h;
  input wire [2:0] in_out_h;
  input wire [1:0] in_st_w;
  input wire [1:0] in_in_wpp;
  input wire [1:0] in_out_wpp;
  input wire [3:0] in_ng;
  input wire [7:0] in_rw;
  input wire [2:0] in_group_words;
  input wire [1:0] in_ngroups;
  input wire [1:0] in_tile_rows;
  input wire [1:0] in_tile_groups;
  input wire [7:0] in_slots;
  input wire [1:0] in_dbl;
  input wire [8:0] in_in_addr;
  input wire [8:0] in_wgt_addr;
  input wire [8:0] in_out_addr;
  input wire [3:0] in_in_pitch;
  input wire [4:0] in_out_pitch;
  input wire [2:0] in_out_pix;
  input wire [3:0] in_tag;
  input wire [1:0] entry_free;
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

  // Build small layers from narrow fields, so that the wide arithmetic of the
  // sequencer sees constant upper bits. Rows of a map never overlap.
  reg [LCTX_W-1:0] in_ctx;
  always @(*) begin
    in_ctx = {LCTX_W{1'b0}};
    in_ctx[LCTX_OP_LSB+:LCTX_OP_W] = in_op;
    in_ctx[LCTX_ACT16_LSB+:9] = in_flags;
    in_ctx[LCTX_KH_LSB+:LCTX_KH_W] = {1'b0, in_kh};
    in_ctx[LCTX_KW_LSB+:LCTX_KW_W] = {1'b0, in_kh};
    in_ctx[LCTX_PAD_T_LSB+:LCTX_PAD_T_W] = {1'b0, in_pad_t};
    in_ctx[LCTX_IN_W_LSB+:LCTX_IN_W_W] = {8'd0, in_in_w};
    in_ctx[LCTX_IN_H_LSB+:LCTX_IN_H_W] = {7'd0, in_in_h};
    in_ctx[LCTX_IN_C_LSB+:LCTX_IN_C_W] = 14'd8;
    in_ctx[LCTX_OUT_W_LSB+:LCTX_OUT_W_W] = {8'd0, in_st_w};
    in_ctx[LCTX_OUT_H_LSB+:LCTX_OUT_H_W] = {7'd0, in_out_h};
    in_ctx[LCTX_OUT_C_LSB+:LCTX_OUT_C_W] = 14'd8;
    in_ctx[LCTX_ST_W_LSB+:LCTX_ST_W_W] = {8'd0, in_st_w};
    in_ctx[LCTX_ST_H_LSB+:LCTX_ST_H_W] = {7'd0, in_out_h};
    in_ctx[LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W] = {9'd0, in_in_wpp};
    in_ctx[LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W] = {9'd0, in_out_wpp};
    in_ctx[LCTX_IN_NG_LSB+:LCTX_IN_NG_W] = {6'd0, in_ng[1:0]};
    in_ctx[LCTX_OUT_NG_LSB+:LCTX_OUT_NG_W] = {6'd0, in_ng[3:2]};
    in_ctx[LCTX_IN_RW_LSB+:LCTX_IN_RW_W] = {4'd0, in_rw[3:0]};
    in_ctx[LCTX_OUT_RW_LSB+:LCTX_OUT_RW_W] = {4'd0, in_rw[7:4]};
    in_ctx[LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W] = {11'd0, in_group_words};
    in_ctx[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W] = {9'd0, in_ngroups};
    in_ctx[LCTX_TILE_ROWS_LSB+:LCTX_TILE_ROWS_W] = {6'd0, in_tile_rows};
    in_ctx[LCTX_TILE_GROUPS_LSB+:LCTX_TILE_GROUPS_W] = {6'd0, in_tile_groups};
    in_ctx[LCTX_IN_A_LSB+:LCTX_IN_A_W] = in_slots[1:0];
    in_ctx[LCTX_IN_B_LSB+:LCTX_IN_B_W] = in_slots[3:2];
    in_ctx[LCTX_IN_DBL_LSB] = in_dbl[0];
    in_ctx[LCTX_OUT_A_LSB+:LCTX_OUT_A_W] = in_slots[5:4];
    in_ctx[LCTX_OUT_B_LSB+:LCTX_OUT_B_W] = in_slots[7:6];
    in_ctx[LCTX_OUT_DBL_LSB] = in_dbl[1];
    in_ctx[LCTX_IN_ADDR_LSB+:LCTX_IN_ADDR_W] = {20'd0, in_in_addr, 3'd0};
    in_ctx[LCTX_WGT_ADDR_LSB+:LCTX_WGT_ADDR_W] = {20'd0, in_wgt_addr, 3'd0};
    in_ctx[LCTX_OUT_ADDR_LSB+:LCTX_OUT_ADDR_W] = {20'd0, in_out_addr, 3'd0};
    in_ctx[LCTX_IN_PITCH_LSB+:LCTX_IN_PITCH_W] = {8'd0, in_in_pitch};
    in_ctx[LCTX_OUT_PITCH_LSB+:LCTX_OUT_PITCH_W] = {7'd0, in_out_pitch};
    in_ctx[LCTX_OUT_PIX_LSB+:LCTX_OUT_PIX_W] = {5'd0, in_out_pix};
    in_ctx[LCTX_TAG_LSB+:LCTX_TAG_W] = in_tag;
  end

  always @(*) begin
    if (in_try) begin
      assume (in_op != 2'd3 && in_kh != 2'd0 && in_in_w != 2'd0 && in_st_w != 2'd0);
      assume (in_in_h != 3'd0 && in_out_h != 3'd0 && in_in_wpp != 2'd0 && in_out_wpp != 2'd0);
      assume (in_group_words != 3'd0 && in_ngroups != 2'd0);
      assume (in_tile_rows != 2'd0 && in_tile_groups != 2'd0);
      assume ({1'b0, in_out_pix} >= {2'b00, in_out_wpp});
      assume ({2'b00, in_in_pitch} >= in_in_w * in_in_wpp);
      assume ({2'b00, in_out_pitch} >= (in_st_w - 2'd1) * in_out_pix + in_out_wpp);
    end
  end

  // Keep every handshake ready, so that only the layers and the store
  // completions vary and the first load after a store falls within the bound
  always @(*) begin
    assume (rd_ready && wr_ready && cmp_ready);
    assume (entry_free == 2'b11);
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
