// Descriptor check and layer context

module wf_cmd_check (
    clk,
    rst_n,
    start,
    desc,
    desc_addr,
    tag,
    first,
    last,
    next_s2,
    prev_cas_out,
    prev_out16,
    prev_st_w,
    prev_st_h,
    prev_out_c,
    prev_out_a,
    done,
    code,
    ctx
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DESC_W = DESC_CFG_BEATS * AXI_DATA_W;
  localparam integer STAGES = 7;
  localparam integer SLOT_WORDS = SPAD_ACT_SLOT_WORDS;
  localparam integer WGT_SLOT_WORDS = SPAD_WGT_SLOT_WORDS;
  localparam integer FC_CHUNKS_INT8 = SPAD_ACT_BANKS * (SPAD_ACT_SLOT_WORDS / 2);
  localparam integer FC_CHUNKS_INT16 = SPAD_ACT_BANKS * (SPAD_ACT_SLOT_WORDS / 4);
  localparam [21:0] GROUP_PARAM_WORDS = 22'd8;
  localparam [12:0] FC_LIMIT_INT8 = FC_CHUNKS_INT8[12:0];
  localparam [12:0] FC_LIMIT_INT16 = FC_CHUNKS_INT16[12:0];
  localparam [12:0] SLOT_WORDS_13 = SLOT_WORDS[12:0];
  localparam [33:0] WGT_SLOT_WORDS_34 = {2'd0, WGT_SLOT_WORDS[31:0]};

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [DESC_W-1:0] desc;
  input wire [31:0] desc_addr;
  input wire [NPU_TAG_W-1:0] tag;
  input wire first;
  input wire last;
  input wire next_s2;
  input wire prev_cas_out;
  input wire prev_out16;
  input wire [LCTX_ST_W_W-1:0] prev_st_w;
  input wire [LCTX_ST_H_W-1:0] prev_st_h;
  input wire [LCTX_OUT_C_W-1:0] prev_out_c;
  input wire [LTILE_SLOT_W-1:0] prev_out_a;
  output wire done;
  output reg [7:0] code;
  output wire [LCTX_W-1:0] ctx;

  // Unpack descriptor words
  wire [31:0] word_cfg = desc[0+:32];
  wire [31:0] word_shape = desc[32+:32];
  wire [31:0] word_chan = desc[64+:32];
  wire [31:0] word_tile = desc[96+:32];
  wire [31:0] in_addr = desc[128+:32];
  wire [31:0] wgt_addr = desc[160+:32];
  wire [31:0] out_addr = desc[192+:32];
  wire [31:0] word_pitch = desc[224+:32];

  wire [LCFG_OP_W-1:0] op = word_cfg[LCFG_OP_LSB+:LCFG_OP_W];
  wire act16 = word_cfg[LCFG_ACT16_BIT];
  wire wgt16 = word_cfg[LCFG_WGT16_BIT];
  wire out16 = word_cfg[LCFG_OUT16_BIT];
  wire relu = word_cfg[LCFG_RELU_BIT];
  wire pool = word_cfg[LCFG_POOL_BIT];
  wire s2 = word_cfg[LCFG_STRIDE2_BIT];
  wire cas_in = word_cfg[LCFG_CAS_IN_BIT];
  wire cas_out = word_cfg[LCFG_CAS_OUT_BIT];
  wire [LCFG_K_W-1:0] kh = word_cfg[LCFG_KH_LSB+:LCFG_K_W];
  wire [LCFG_K_W-1:0] kw = word_cfg[LCFG_KW_LSB+:LCFG_K_W];
  wire [LCFG_PAD_W-1:0] pad_t = word_cfg[LCFG_PAD_T_LSB+:LCFG_PAD_W];
  wire [LCFG_PAD_W-1:0] pad_b = word_cfg[LCFG_PAD_B_LSB+:LCFG_PAD_W];
  wire [LCFG_PAD_W-1:0] pad_l = word_cfg[LCFG_PAD_L_LSB+:LCFG_PAD_W];
  wire [LCFG_PAD_W-1:0] pad_r = word_cfg[LCFG_PAD_R_LSB+:LCFG_PAD_W];
  wire [LSHAPE_DIM_W-1:0] in_w = word_shape[LSHAPE_IN_W_LSB+:LSHAPE_DIM_W];
  wire [LSHAPE_DIM_W-1:0] in_h = word_shape[LSHAPE_IN_H_LSB+:LSHAPE_DIM_W];
  wire [LCHAN_C_W-1:0] in_c = word_chan[LCHAN_IN_C_LSB+:LCHAN_C_W];
  wire [LCHAN_C_W-1:0] out_c = word_chan[LCHAN_OUT_C_LSB+:LCHAN_C_W];
  wire [LTILE_ROWS_W-1:0] tile_rows = word_tile[LTILE_ROWS_LSB+:LTILE_ROWS_W];
  wire [LTILE_GROUPS_W-1:0] tile_groups = word_tile[LTILE_GROUPS_LSB+:LTILE_GROUPS_W];
  wire [LTILE_SLOT_W-1:0] in_a = word_tile[LTILE_IN_A_LSB+:LTILE_SLOT_W];
  wire [LTILE_SLOT_W-1:0] in_b = word_tile[LTILE_IN_B_LSB+:LTILE_SLOT_W];
  wire [LTILE_SLOT_W-1:0] out_a = word_tile[LTILE_OUT_A_LSB+:LTILE_SLOT_W];
  wire [LTILE_SLOT_W-1:0] out_b = word_tile[LTILE_OUT_B_LSB+:LTILE_SLOT_W];
  wire [LPITCH_ROW_W-1:0] in_pitch = word_pitch[LPITCH_IN_ROW_LSB+:LPITCH_ROW_W];
  wire [LPITCH_ROW_W-1:0] out_pitch = word_pitch[LPITCH_OUT_ROW_LSB+:LPITCH_ROW_W];
  wire [LPITCH_PIX_W-1:0] out_pix = word_pitch[LPITCH_OUT_PIX_LSB+:LPITCH_PIX_W];

  // Reserved descriptor bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{word_cfg[31:28], word_cfg[19], word_cfg[15], word_cfg[3:2], word_shape[31:26],
                       word_shape[15:10], word_chan[31:30], word_chan[15:14], word_tile[31:29],
                       word_tile[23:21]};
  /* verilator lint_on UNUSEDSIGNAL */

  wire is_dw = (op == OP_DWCONV);
  wire is_fc = (op == OP_FC);
  wire out_s2 = cas_out & next_s2;

  // Fully connected layers use slots IN_A and OUT_A alone
  wire in_dbl = word_tile[LTILE_IN_DBL_BIT] && !is_fc;
  wire out_dbl = word_tile[LTILE_OUT_DBL_BIT] && !is_fc;

  reg [STAGES-1:0] stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= {STAGES{1'b0}};
    else stage_valid <= {stage_valid[STAGES-2:0], start};
  end

  assign done = stage_valid[STAGES-1];

  // Largest group that the layer context can carry
  localparam [21:0] GROUP_WORDS_MAX = (22'd1 << LCTX_GROUP_WORDS_W) - 22'd1;

  // Stage 1: sums, words per pixel, group counts
  reg  [10:0] ext_w_s1;
  reg  [10:0] ext_h_s1;
  reg  [12:0] in_wpp_s1;
  reg  [12:0] out_wpp_s1;
  reg  [ 7:0] in_ng_s1;
  reg  [10:0] cpk_s1;
  reg  [11:0] ngroups_s1;
  reg  [ 5:0] khkw_s1;

  // Rounding sums lose their low bits in the shifts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] in_c_wide = {1'b0, in_c};
  wire [14:0] out_c_wide = {1'b0, out_c};
  wire [14:0] in_wpp_full = act16 ? ((in_c_wide + 15'd3) >> 2) : ((in_c_wide + 15'd7) >> 3);
  wire [14:0] out_wpp_full = out16 ? ((out_c_wide + 15'd3) >> 2) : ((out_c_wide + 15'd7) >> 3);
  wire [14:0] cpk_full = (in_c_wide + 15'd15) >> 4;
  wire [14:0] ngroups_full = (out_c_wide + 15'd7) >> 3;
  wire [10:0] in_w_wide = {1'b0, in_w};
  wire [10:0] in_ng_full = s2 ? (((in_w_wide + 11'd15) >> 4) << 1) : ((in_w_wide + 11'd7) >> 3);
  wire [10:0] out_ng_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    ext_w_s1   <= {1'b0, in_w} + {9'd0, pad_l} + {9'd0, pad_r};
    ext_h_s1   <= {1'b0, in_h} + {9'd0, pad_t} + {9'd0, pad_b};
    in_wpp_s1  <= in_wpp_full[12:0];
    out_wpp_s1 <= out_wpp_full[12:0];
    in_ng_s1   <= in_ng_full[7:0];
    cpk_s1     <= is_dw ? 11'd1 : cpk_full[10:0];
    ngroups_s1 <= ngroups_full[11:0];
    khkw_s1    <= kh * kw;
  end

  // Stage 2: output size and first products
  reg  [10:0] out_w_s2;
  reg  [10:0] out_h_s2;
  reg         ext_short_s2;
  reg  [20:0] in_rw_s2;
  reg  [22:0] in_w_wpp_s2;
  reg  [16:0] nchunk_s2;
  reg  [21:0] in_span_s2;
  reg  [10:0] in_rows_s2;
  reg  [12:0] fc_chunks_s2;

  wire [10:0] ext_w_less = ext_w_s1 - {8'd0, kw};
  wire [10:0] ext_h_less = ext_h_s1 - {8'd0, kh};
  wire [10:0] tile_in_rows = ({3'd0, tile_rows - 8'd1} << s2) + {8'd0, kh};
  wire [12:0] fc_chunks_full = act16 ? ((in_wpp_s1 + 13'd3) >> 2) : ((in_wpp_s1 + 13'd1) >> 1);

  always @(posedge clk) begin
    out_w_s2     <= is_fc ? 11'd1 : (ext_w_less >> s2) + 11'd1;
    out_h_s2     <= is_fc ? 11'd1 : (ext_h_less >> s2) + 11'd1;
    ext_short_s2 <= (ext_w_s1 < {8'd0, kw}) || (ext_h_s1 < {8'd0, kh});
    in_rw_s2     <= in_wpp_s1 * in_ng_s1;
    in_w_wpp_s2  <= in_w * in_wpp_s1;
    nchunk_s2    <= is_fc ? {6'd0, cpk_s1} : cpk_s1 * khkw_s1;
    in_span_s2   <= in_h * in_pitch;
    if (cas_in || ({1'b0, in_h} < tile_in_rows)) in_rows_s2 <= {1'b0, in_h};
    else in_rows_s2 <= tile_in_rows;
    fc_chunks_s2 <= fc_chunks_full;
  end

  // Stage 3: stored size, input tile and group size
  reg  [10:0] st_w_s3;
  reg  [10:0] st_h_s3;
  reg  [31:0] in_tile_s3;
  reg  [21:0] group_words_s3;
  reg         cas_rows_s3;

  wire [21:0] dw_words = {16'd0, khkw_s1} << wgt16;
  wire [21:0] conv_words = wgt16 ? {nchunk_s2, 5'd0} : {1'b0, nchunk_s2, 4'd0};
  wire [21:0] group_extra = is_dw ? dw_words : conv_words;

  always @(posedge clk) begin
    st_w_s3        <= pool ? (out_w_s2 >> 1) : out_w_s2;
    st_h_s3        <= pool ? (out_h_s2 >> 1) : out_h_s2;
    in_tile_s3     <= in_rows_s2 * in_rw_s2;
    group_words_s3 <= GROUP_PARAM_WORDS + group_extra;
    cas_rows_s3    <= {3'd0, tile_rows} < out_h_s2;
  end

  // Stage 4: output layout and weight tile
  reg [ 7:0] out_ng_s4;
  reg [10:0] st_rows_s4;
  reg [18:0] st_w_pix_s4;
  reg [22:0] out_span_s4;
  reg [33:0] wgt_tile_s4;
  reg [32:0] in_end_s4;

  assign out_ng_full = out_s2 ? (((st_w_s3 + 11'd15) >> 4) << 1) : ((st_w_s3 + 11'd7) >> 3);
  wire [11:0] tile_group_count = ({4'd0, tile_groups} < ngroups_s1) ? {4'd0, tile_groups} : ngroups_s1;

  always @(posedge clk) begin
    out_ng_s4 <= out_ng_full[7:0];
    if (cas_out) st_rows_s4 <= st_h_s3;
    else st_rows_s4 <= {3'd0, pool ? (tile_rows >> 1) : tile_rows};
    st_w_pix_s4 <= st_w_s3 * out_pix;
    out_span_s4 <= st_h_s3 * out_pitch;
    wgt_tile_s4 <= tile_group_count * group_words_s3;
    in_end_s4   <= {1'b0, in_addr} + {8'd0, in_span_s2, 3'd0};
  end

  // Stage 5: output words per row
  reg [20:0] out_rw_s5;
  reg [32:0] out_end_s5;

  always @(posedge clk) begin
    out_rw_s5  <= out_wpp_s1 * out_ng_s4;
    out_end_s5 <= {1'b0, out_addr} + {7'd0, out_span_s4, 3'd0};
  end

  // Stage 6: output tile and overlap
  reg [31:0] out_tile_s6;
  reg        overlap_s6;

  always @(posedge clk) begin
    out_tile_s6 <= st_rows_s4 * out_rw_s5;
    overlap_s6  <= ({1'b0, in_addr} < out_end_s5) && ({1'b0, out_addr} < in_end_s4);
  end

  // Collect failing rules
  wire pads_zero = (pad_t == 2'd0) && (pad_b == 2'd0) && (pad_l == 2'd0) && (pad_r == 2'd0);

  wire bad_op = (op == 2'd3) || (is_fc && (pool || cas_in));

  wire bad_kernel = (kh == 3'd0) || (kw == 3'd0) ||
      (is_fc && ((kh != 3'd1) || (kw != 3'd1) || !pads_zero || s2));

  wire bad_shape = (in_w == 10'd0) || (in_h == 10'd0) || (in_c == 14'd0) || (out_c == 14'd0) ||
      ext_short_s2 || (is_dw && (in_c != out_c)) || (is_fc && ((in_w != 10'd1) || (in_h != 10'd1))) ||
      (!cas_in && ({11'd0, in_pitch} < in_w_wpp_s2)) ||
      (!cas_out && (({5'd0, out_pix} < out_wpp_s1) || ({7'd0, out_pitch} < st_w_pix_s4))) ||
      (st_w_s3 == 11'd0) || (st_h_s3 == 11'd0) || out_w_s2[10] || out_h_s2[10] ||
      (group_words_s3 > GROUP_WORDS_MAX);

  wire bad_tile_conv = (tile_rows == 8'd0) || tile_rows[0] || (tile_groups == 8'd0) ||
      (in_tile_s3 > SLOT_WORDS) || (out_tile_s6 > SLOT_WORDS);
  wire bad_tile_fc = (fc_chunks_s2 > (act16 ? FC_LIMIT_INT16 : FC_LIMIT_INT8)) ||
      (out_wpp_s1 > SLOT_WORDS_13);
  wire bad_tile = is_fc ? bad_tile_fc : bad_tile_conv;

  wire slot_clash = (in_dbl && (in_a == in_b)) || (in_a == out_a) || (out_dbl && (in_a == out_b)) ||
      (in_dbl && (in_b == out_a)) || (in_dbl && out_dbl && (in_b == out_b)) ||
      (out_dbl && (out_a == out_b));

  wire bad_overlap = !cas_in && !cas_out && overlap_s6;

  wire bad_cas_in = cas_in && (first || !prev_cas_out || (prev_out16 != act16) ||
      (prev_st_w != in_w) || (prev_st_h != in_h) || (prev_out_c != in_c) ||
      (prev_out_a != in_a) || in_dbl || cas_rows_s3);
  wire bad_cas_out = cas_out && (last || out_dbl);
  wire bad_cascade = bad_cas_in || bad_cas_out || (!first && prev_cas_out && !cas_in);

  wire bad_align = (in_addr[2:0] != 3'd0) || (wgt_addr[2:0] != 3'd0) || (out_addr[2:0] != 3'd0);

  wire bad_wgt_fit = !is_fc && (wgt_tile_s4 > WGT_SLOT_WORDS_34);

  // Report the lowest failing code
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) code <= CODE_OK;
    else if (stage_valid[STAGES-2]) begin
      if (bad_op) code <= CODE_BAD_OP;
      else if (bad_kernel) code <= CODE_BAD_KERNEL;
      else if (bad_shape) code <= CODE_BAD_SHAPE;
      else if (bad_tile) code <= CODE_BAD_TILE;
      else if (slot_clash) code <= CODE_SLOT_CLASH;
      else if (bad_overlap) code <= CODE_OVERLAP;
      else if (bad_cascade) code <= CODE_CASCADE;
      else if (bad_align) code <= CODE_ALIGN;
      else if (bad_wgt_fit) code <= CODE_WGT_FIT;
      else code <= CODE_OK;
    end
  end

  // Pack the layer context
  assign ctx[LCTX_OP_LSB+:LCTX_OP_W] = op;
  assign ctx[LCTX_ACT16_LSB] = act16;
  assign ctx[LCTX_WGT16_LSB] = wgt16;
  assign ctx[LCTX_OUT16_LSB] = out16;
  assign ctx[LCTX_RELU_LSB] = relu;
  assign ctx[LCTX_POOL_LSB] = pool;
  assign ctx[LCTX_S2_LSB] = s2;
  assign ctx[LCTX_CAS_IN_LSB] = cas_in;
  assign ctx[LCTX_CAS_OUT_LSB] = cas_out;
  assign ctx[LCTX_OUT_S2_LSB] = out_s2;
  assign ctx[LCTX_KH_LSB+:LCTX_KH_W] = kh;
  assign ctx[LCTX_KW_LSB+:LCTX_KW_W] = kw;
  assign ctx[LCTX_PAD_T_LSB+:LCTX_PAD_T_W] = pad_t;
  assign ctx[LCTX_PAD_B_LSB+:LCTX_PAD_B_W] = pad_b;
  assign ctx[LCTX_PAD_L_LSB+:LCTX_PAD_L_W] = pad_l;
  assign ctx[LCTX_PAD_R_LSB+:LCTX_PAD_R_W] = pad_r;
  assign ctx[LCTX_IN_W_LSB+:LCTX_IN_W_W] = in_w;
  assign ctx[LCTX_IN_H_LSB+:LCTX_IN_H_W] = in_h;
  assign ctx[LCTX_IN_C_LSB+:LCTX_IN_C_W] = in_c;
  assign ctx[LCTX_OUT_W_LSB+:LCTX_OUT_W_W] = out_w_s2[LCTX_OUT_W_W-1:0];
  assign ctx[LCTX_OUT_H_LSB+:LCTX_OUT_H_W] = out_h_s2[LCTX_OUT_H_W-1:0];
  assign ctx[LCTX_OUT_C_LSB+:LCTX_OUT_C_W] = out_c;
  assign ctx[LCTX_ST_W_LSB+:LCTX_ST_W_W] = st_w_s3[LCTX_ST_W_W-1:0];
  assign ctx[LCTX_ST_H_LSB+:LCTX_ST_H_W] = st_h_s3[LCTX_ST_H_W-1:0];
  assign ctx[LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W] = in_wpp_s1[LCTX_IN_WPP_W-1:0];
  assign ctx[LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W] = out_wpp_s1[LCTX_OUT_WPP_W-1:0];
  assign ctx[LCTX_IN_NG_LSB+:LCTX_IN_NG_W] = in_ng_s1;
  assign ctx[LCTX_OUT_NG_LSB+:LCTX_OUT_NG_W] = out_ng_s4;
  assign ctx[LCTX_IN_RW_LSB+:LCTX_IN_RW_W] = in_rw_s2[LCTX_IN_RW_W-1:0];
  assign ctx[LCTX_OUT_RW_LSB+:LCTX_OUT_RW_W] = out_rw_s5[LCTX_OUT_RW_W-1:0];
  assign ctx[LCTX_CPK_LSB+:LCTX_CPK_W] = cpk_s1[LCTX_CPK_W-1:0];
  assign ctx[LCTX_NCHUNK_LSB+:LCTX_NCHUNK_W] = nchunk_s2[LCTX_NCHUNK_W-1:0];
  assign ctx[LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W] = group_words_s3[LCTX_GROUP_WORDS_W-1:0];
  assign ctx[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W] = ngroups_s1[LCTX_NGROUPS_W-1:0];
  assign ctx[LCTX_TILE_ROWS_LSB+:LCTX_TILE_ROWS_W] = tile_rows;
  assign ctx[LCTX_TILE_GROUPS_LSB+:LCTX_TILE_GROUPS_W] = tile_groups;
  assign ctx[LCTX_IN_A_LSB+:LCTX_IN_A_W] = in_a;
  assign ctx[LCTX_IN_B_LSB+:LCTX_IN_B_W] = in_b;
  assign ctx[LCTX_IN_DBL_LSB] = in_dbl;
  assign ctx[LCTX_OUT_A_LSB+:LCTX_OUT_A_W] = out_a;
  assign ctx[LCTX_OUT_B_LSB+:LCTX_OUT_B_W] = out_b;
  assign ctx[LCTX_OUT_DBL_LSB] = out_dbl;
  assign ctx[LCTX_IN_ADDR_LSB+:LCTX_IN_ADDR_W] = in_addr;
  assign ctx[LCTX_WGT_ADDR_LSB+:LCTX_WGT_ADDR_W] = wgt_addr;
  assign ctx[LCTX_OUT_ADDR_LSB+:LCTX_OUT_ADDR_W] = out_addr;
  assign ctx[LCTX_IN_PITCH_LSB+:LCTX_IN_PITCH_W] = in_pitch;
  assign ctx[LCTX_OUT_PITCH_LSB+:LCTX_OUT_PITCH_W] = out_pitch;
  assign ctx[LCTX_OUT_PIX_LSB+:LCTX_OUT_PIX_W] = out_pix;
  assign ctx[LCTX_DESC_ADDR_LSB+:LCTX_DESC_ADDR_W] = desc_addr;
  assign ctx[LCTX_TAG_LSB+:LCTX_TAG_W] = tag;

endmodule
