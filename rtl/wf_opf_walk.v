// Operand fetch loop walker

module wf_opf_walk (
    clk,
    rst_n,
    cmd_clear,
    cmd_flush,
    walk_cmd_valid,
    walk_cmd,
    walk_cmd_pop,
    walk_step_valid,
    walk_step_ready,
    walk_step_fc,
    walk_step_dw,
    walk_step_act16,
    walk_step_wgt16,
    walk_step_s2,
    walk_step_row_ok,
    walk_step_need,
    walk_step_addr,
    walk_step_ix0,
    walk_step_in_w,
    walk_step_ncols,
    walk_step_bank,
    walk_step_planes,
    walk_step_word_slot,
    walk_step_plane_step,
    walk_step_in_slot,
    walk_step_in_ticket,
    walk_step_release,
    walk_step_tag,
    walk_step_first,
    walk_step_last,
    walk_step_acc,
    walk_step_chunk_end,
    walk_step_lmin,
    walk_step_nf,
    walk_step_lane_hi,
    walk_chunk_valid,
    walk_chunk_ready,
    walk_chunk_start,
    walk_chunk_words,
    walk_chunk_params,
    walk_chunk_fc,
    walk_chunk_slot,
    walk_chunk_release,
    walk_chunk_tag,
    walk_pass_valid,
    walk_pass_ready,
    walk_pass
);

  // Include files carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OPF_WIDX_W = LCTX_GROUP_WORDS_W + LCTX_NGROUPS_W;
  localparam integer OPF_POS_W = 12;
  localparam integer OPF_WORD_W = 14;
  localparam integer OPF_CHUNK_W = 16;
  localparam [2:0] WALK_MUL_LAST = 3'd7;
  localparam [5:0] WALK_PARAM_WORDS = 6'd8;
  localparam [5:0] WALK_CONV_WORDS = 6'd16;
  localparam [NPU_LEN_W-1:0] WALK_LMIN_FLOOR = 7'd4;
  localparam [3:0] WALK_COLS = NPU_COLS[3:0];
  localparam [3:0] WALK_ROWS = NPU_ROWS[3:0];
  localparam integer OPF_INFO_NPASS = PASS_PARAMS_LSB;

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_SETUP = 2'd1;
  localparam [1:0] WALK_RUN = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire cmd_flush;
  input wire walk_cmd_valid;
  input wire [CCMD_W-1:0] walk_cmd;
  output wire walk_cmd_pop;
  output wire walk_step_valid;
  input wire walk_step_ready;
  output wire walk_step_fc;
  output wire walk_step_dw;
  output wire walk_step_act16;
  output wire walk_step_wgt16;
  output wire walk_step_s2;
  output wire walk_step_row_ok;
  output wire [SPAD_ROWS_W:0] walk_step_need;
  output wire [SPAD_ACT_AW-1:0] walk_step_addr;
  output wire [OPF_POS_W-1:0] walk_step_ix0;
  output wire [LCTX_IN_W_W-1:0] walk_step_in_w;
  output wire [3:0] walk_step_ncols;
  output wire [2:0] walk_step_bank;
  output wire [2:0] walk_step_planes;
  output wire [1:0] walk_step_word_slot;
  output wire [LCTX_IN_NG_W-1:0] walk_step_plane_step;
  output wire [CCMD_IN_SLOT_W-1:0] walk_step_in_slot;
  output wire [CCMD_IN_TICKET_W-1:0] walk_step_in_ticket;
  output wire walk_step_release;
  output wire [NPU_TAG_W-1:0] walk_step_tag;
  output wire walk_step_first;
  output wire walk_step_last;
  output wire walk_step_acc;
  output wire walk_step_chunk_end;
  output wire [NPU_LEN_W-1:0] walk_step_lmin;
  output wire [3:0] walk_step_nf;
  output wire walk_step_lane_hi;
  output wire walk_chunk_valid;
  input wire walk_chunk_ready;
  output wire [OPF_WIDX_W-1:0] walk_chunk_start;
  output wire [5:0] walk_chunk_words;
  output wire walk_chunk_params;
  output wire walk_chunk_fc;
  output wire walk_chunk_slot;
  output wire walk_chunk_release;
  output wire [NPU_TAG_W-1:0] walk_chunk_tag;
  output wire walk_pass_valid;
  input wire walk_pass_ready;
  output wire [OPF_INFO_NPASS-1:0] walk_pass;

  // Decode command fields
  wire [LCTX_OP_W-1:0] cmd_op = walk_cmd[CCMD_CTX_LSB+LCTX_OP_LSB+:LCTX_OP_W];
  wire cmd_act16 = walk_cmd[CCMD_CTX_LSB+LCTX_ACT16_LSB];
  wire cmd_wgt16 = walk_cmd[CCMD_CTX_LSB+LCTX_WGT16_LSB];
  wire cmd_s2 = walk_cmd[CCMD_CTX_LSB+LCTX_S2_LSB];
  wire cmd_cas_in = walk_cmd[CCMD_CTX_LSB+LCTX_CAS_IN_LSB];
  wire [LCTX_KH_W-1:0] cmd_kh = walk_cmd[CCMD_CTX_LSB+LCTX_KH_LSB+:LCTX_KH_W];
  wire [LCTX_KW_W-1:0] cmd_kw = walk_cmd[CCMD_CTX_LSB+LCTX_KW_LSB+:LCTX_KW_W];
  wire [LCTX_PAD_T_W-1:0] cmd_pad_t = walk_cmd[CCMD_CTX_LSB+LCTX_PAD_T_LSB+:LCTX_PAD_T_W];
  wire [LCTX_PAD_L_W-1:0] cmd_pad_l = walk_cmd[CCMD_CTX_LSB+LCTX_PAD_L_LSB+:LCTX_PAD_L_W];
  wire [LCTX_IN_W_W-1:0] cmd_in_w = walk_cmd[CCMD_CTX_LSB+LCTX_IN_W_LSB+:LCTX_IN_W_W];
  wire [LCTX_IN_H_W-1:0] cmd_in_h = walk_cmd[CCMD_CTX_LSB+LCTX_IN_H_LSB+:LCTX_IN_H_W];
  wire [LCTX_OUT_W_W-1:0] cmd_out_w = walk_cmd[CCMD_CTX_LSB+LCTX_OUT_W_LSB+:LCTX_OUT_W_W];
  wire [LCTX_OUT_C_W-1:0] cmd_out_c = walk_cmd[CCMD_CTX_LSB+LCTX_OUT_C_LSB+:LCTX_OUT_C_W];
  wire [LCTX_IN_WPP_W-1:0] cmd_in_wpp = walk_cmd[CCMD_CTX_LSB+LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W];
  wire [LCTX_IN_NG_W-1:0] cmd_in_ng = walk_cmd[CCMD_CTX_LSB+LCTX_IN_NG_LSB+:LCTX_IN_NG_W];
  wire [LCTX_IN_RW_W-1:0] cmd_in_rw = walk_cmd[CCMD_CTX_LSB+LCTX_IN_RW_LSB+:LCTX_IN_RW_W];
  wire [LCTX_CPK_W-1:0] cmd_cpk = walk_cmd[CCMD_CTX_LSB+LCTX_CPK_LSB+:LCTX_CPK_W];
  wire [LCTX_GROUP_WORDS_W-1:0] cmd_group_words =
      walk_cmd[CCMD_CTX_LSB+LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W];
  wire [LCTX_NGROUPS_W-1:0] cmd_ngroups = walk_cmd[CCMD_CTX_LSB+LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W];
  wire [LCTX_TAG_W-1:0] cmd_tag = walk_cmd[CCMD_CTX_LSB+LCTX_TAG_LSB+:LCTX_TAG_W];
  wire [CCMD_Y0_W-1:0] cmd_y0 = walk_cmd[CCMD_Y0_LSB+:CCMD_Y0_W];
  wire [CCMD_ROWS_W-1:0] cmd_rows = walk_cmd[CCMD_ROWS_LSB+:CCMD_ROWS_W];
  wire [CCMD_IN_ROW0_W-1:0] cmd_in_row0 = walk_cmd[CCMD_IN_ROW0_LSB+:CCMD_IN_ROW0_W];
  wire [CCMD_IN_SLOT_W-1:0] cmd_in_slot = walk_cmd[CCMD_IN_SLOT_LSB+:CCMD_IN_SLOT_W];
  wire [CCMD_IN_TICKET_W-1:0] cmd_in_ticket = walk_cmd[CCMD_IN_TICKET_LSB+:CCMD_IN_TICKET_W];
  wire cmd_in_release = walk_cmd[CCMD_IN_RELEASE_LSB];
  wire [CCMD_G0_W-1:0] cmd_g0 = walk_cmd[CCMD_G0_LSB+:CCMD_G0_W];
  wire [CCMD_GROUPS_W-1:0] cmd_groups = walk_cmd[CCMD_GROUPS_LSB+:CCMD_GROUPS_W];
  wire cmd_wgt_slot = walk_cmd[CCMD_WGT_SLOT_LSB];
  wire cmd_wgt_release = walk_cmd[CCMD_WGT_RELEASE_LSB];
  wire cmd_out_first = walk_cmd[CCMD_OUT_FIRST_LSB];
  wire cmd_out_last = walk_cmd[CCMD_OUT_LAST_LSB];
  wire cmd_layer_last = walk_cmd[CCMD_LAYER_LAST_LSB];

  wire cmd_fc = (cmd_op == OP_FC);
  wire cmd_dw = (cmd_op == OP_DWCONV);

  // Set loop bounds per layer type
  wire [LCTX_KH_W-1:0] walk_kh = cmd_fc ? {{(LCTX_KH_W - 1) {1'b0}}, 1'b1} : cmd_kh;
  wire [LCTX_KW_W-1:0] walk_kw = cmd_fc ? {{(LCTX_KW_W - 1) {1'b0}}, 1'b1} : cmd_kw;
  wire [LCTX_CPK_W-1:0] walk_cpk = cmd_dw ? {{(LCTX_CPK_W - 1) {1'b0}}, 1'b1} : cmd_cpk;
  wire [LCTX_OUT_W_W-1:0] walk_out_w = cmd_fc ? {{(LCTX_OUT_W_W - 1) {1'b0}}, 1'b1} : cmd_out_w;

  // Hold loop counters and running sums
  reg [1:0] walk_state;
  reg [2:0] walk_mul_count;
  reg [SPAD_ACT_AW-1:0] walk_mul_row_acc;
  reg [SPAD_ACT_AW-1:0] walk_mul_row_mcand;
  reg [LCTX_IN_RW_W-1:0] walk_mul_row_mplier;
  reg [SPAD_ACT_AW-1:0] walk_mul_grp_acc;
  reg [SPAD_ACT_AW-1:0] walk_mul_grp_mcand;
  reg [LCTX_IN_NG_W-1:0] walk_mul_grp_mplier;

  reg [CCMD_G0_W-1:0] walk_g;
  reg [CCMD_G0_W-1:0] walk_g_end;
  reg [CCMD_Y0_W-1:0] walk_yp;
  reg [CCMD_Y0_W:0] walk_y_end;
  reg [LCTX_OUT_W_W-1:0] walk_x0;
  reg [OPF_POS_W-1:0] walk_x0s;
  reg [OPF_POS_W-1:0] walk_iy_pass;
  reg [OPF_POS_W-1:0] walk_iy_start;
  reg [SPAD_ROWS_W-1:0] walk_need_pass;
  reg [SPAD_ROWS_W-1:0] walk_need_start;
  reg [LCTX_KH_W-1:0] walk_ky;
  reg [LCTX_KW_W-1:0] walk_kx;
  reg [LCTX_CPK_W-1:0] walk_cg;
  reg [OPF_CHUNK_W-1:0] walk_k;
  reg walk_row;
  reg walk_first_pass;
  reg [OPF_WIDX_W-1:0] walk_grp_wbase;
  reg [SPAD_ACT_AW-1:0] walk_grp_ng;
  reg [SPAD_ACT_AW-1:0] walk_rowbase_cmd;
  reg [SPAD_ACT_AW-1:0] walk_rowbase_pass;
  reg [SPAD_ACT_AW-1:0] walk_ky_off;
  reg [SPAD_ACT_AW-1:0] walk_cg_off;

  // Find pass and chunk boundaries
  wire [CCMD_Y0_W:0] walk_yp_next = {1'b0, walk_yp} + 1'b1;
  wire [CCMD_Y0_W:0] walk_yp_pair = {1'b0, walk_yp} + 11'd2;
  wire walk_rows2 = !cmd_fc && (walk_yp_next < walk_y_end);
  wire walk_row_last = !walk_rows2 || walk_row;
  wire walk_chunk_first = (walk_ky == 0) && (walk_kx == 0) && (walk_cg == 0);
  wire walk_cg_last = (walk_cg == walk_cpk - 1'b1);
  wire walk_kx_last = (walk_kx == walk_kw - 1'b1);
  wire walk_ky_last = (walk_ky == walk_kh - 1'b1);
  wire walk_chunk_last = walk_ky_last && walk_kx_last && walk_cg_last;
  wire walk_pass_end = walk_chunk_last && walk_row_last;
  wire [LCTX_OUT_W_W:0] walk_x_next = {1'b0, walk_x0} + {7'd0, WALK_COLS};
  wire walk_x_last = (walk_x_next >= {1'b0, walk_out_w});
  wire walk_y_last = (walk_yp_pair >= walk_y_end);
  wire walk_g_last = (walk_g == walk_g_end);
  wire walk_cmd_last_pass = walk_x_last && walk_y_last && walk_g_last;
  wire walk_step_first_w = walk_chunk_first && !walk_row;

  // Count columns and filters
  wire [LCTX_OUT_W_W-1:0] walk_cols_left = walk_out_w - walk_x0;
  wire [3:0] walk_ncols = (walk_cols_left >= {6'd0, WALK_COLS}) ? WALK_COLS : walk_cols_left[3:0];
  wire [LCTX_OUT_C_W-1:0] walk_f0 = {walk_g[LCTX_OUT_C_W-4:0], 3'b000};
  wire [LCTX_OUT_C_W-1:0] walk_filt_left = cmd_out_c - walk_f0;
  wire [3:0] walk_nf = (walk_filt_left >= {10'd0, WALK_ROWS}) ? WALK_ROWS : walk_filt_left[3:0];

  // Locate the input row
  wire [OPF_POS_W-1:0] walk_row_delta = walk_row ? (cmd_s2 ? 12'd2 : 12'd1) : 12'd0;
  wire [OPF_POS_W-1:0] walk_iy = walk_iy_pass + {{(OPF_POS_W - LCTX_KH_W) {1'b0}}, walk_ky} +
      walk_row_delta;
  wire walk_iy_inside = !walk_iy[OPF_POS_W-1] &&
      (walk_iy < {{(OPF_POS_W - LCTX_IN_H_W) {1'b0}}, cmd_in_h});

  // Count the slot rows a step needs, or flag that it needs the whole slot
  wire [SPAD_ROWS_W-1:0] walk_need_rows = walk_need_pass +
      {{(SPAD_ROWS_W - LCTX_KH_W) {1'b0}}, walk_ky} + walk_row_delta[SPAD_ROWS_W-1:0];
  wire walk_need_full = cmd_fc || cmd_cas_in;

  // Count word planes of this chunk
  wire [OPF_WORD_W-1:0] walk_cg_ext = {{(OPF_WORD_W - LCTX_CPK_W) {1'b0}}, walk_cg};
  wire [OPF_WORD_W-1:0] walk_g_ext = {{(OPF_WORD_W - CCMD_G0_W) {1'b0}}, walk_g};
  wire [OPF_WORD_W-1:0] walk_w0_conv = walk_cg_ext << (cmd_act16 ? 2 : 1);
  wire [OPF_WORD_W-1:0] walk_w0_dw = walk_g_ext << cmd_act16;
  wire [OPF_WORD_W-1:0] walk_w0_fc = walk_k[OPF_WORD_W-1:0] << (cmd_act16 ? 2 : 1);
  wire [OPF_WORD_W-1:0] walk_w0 = cmd_fc ? walk_w0_fc : (cmd_dw ? walk_w0_dw : walk_w0_conv);
  wire [OPF_WORD_W-1:0] walk_wpp = {{(OPF_WORD_W - LCTX_IN_WPP_W) {1'b0}}, cmd_in_wpp};
  wire [OPF_WORD_W-1:0] walk_words_left = walk_wpp - walk_w0;
  wire [2:0] walk_plane_max = cmd_dw ? (cmd_act16 ? 3'd2 : 3'd1) : (cmd_act16 ? 3'd4 : 3'd2);
  wire [2:0] walk_planes = (walk_w0 >= walk_wpp) ? 3'd0 :
      ((walk_words_left >= {{(OPF_WORD_W - 3) {1'b0}}, walk_plane_max}) ?
       walk_plane_max : walk_words_left[2:0]);

  // Form the address of plane 0
  wire [SPAD_ACT_AW-1:0] walk_slot_base = {1'b0, cmd_in_slot, 7'd0} + {2'b00, cmd_in_slot, 6'd0};
  wire [SPAD_ACT_AW-1:0] walk_rw_ext = {{(SPAD_ACT_AW - LCTX_IN_RW_W) {1'b0}}, cmd_in_rw};
  wire [SPAD_ACT_AW-1:0] walk_ng_ext = {{(SPAD_ACT_AW - LCTX_IN_NG_W) {1'b0}}, cmd_in_ng};
  wire [SPAD_ACT_AW-1:0] walk_row_off = walk_row ? (cmd_s2 ? {walk_rw_ext[SPAD_ACT_AW-2:0], 1'b0} :
      walk_rw_ext) : {SPAD_ACT_AW{1'b0}};
  wire [SPAD_ACT_AW-1:0] walk_plane_off = cmd_dw ? walk_grp_ng : walk_cg_off;
  wire [SPAD_ACT_AW-1:0] walk_addr_conv = walk_slot_base + walk_rowbase_pass + walk_ky_off +
      walk_row_off + walk_plane_off;
  wire [SPAD_ACT_AW-1:0] walk_fc_row = cmd_act16 ? {walk_k[SPAD_ACT_AW:3], 2'b00} :
      {1'b0, walk_k[SPAD_ACT_AW:3], 1'b0};
  wire [SPAD_ACT_AW-1:0] walk_addr_fc = walk_slot_base + walk_fc_row;

  // Locate the first input column
  wire [OPF_POS_W-1:0] walk_ix0 = walk_x0s + {{(OPF_POS_W - LCTX_KW_W) {1'b0}}, walk_kx} -
      {{(OPF_POS_W - LCTX_PAD_L_W) {1'b0}}, cmd_pad_l};

  // Compute the minimum step length
  wire [LCTX_IN_WPP_W-1:0] walk_wpc = cmd_act16 ? 11'd4 : 11'd2;
  wire [2:0] walk_a_conv = (cmd_in_wpp < walk_wpc) ? cmd_in_wpp[2:0] : walk_wpc[2:0];
  wire [2:0] walk_a_r = cmd_dw ? (cmd_act16 ? 3'd2 : 3'd1) : walk_a_conv;
  wire [5:0] walk_chunk_words_w = cmd_dw ? (cmd_wgt16 ? 6'd2 : 6'd1) : (WALK_CONV_WORDS << cmd_wgt16);
  wire [5:0] walk_w_sum = walk_chunk_words_w + (walk_chunk_last ? WALK_PARAM_WORDS : 6'd0) + 6'd3;
  wire [NPU_LEN_W-1:0] walk_w_r = {{(NPU_LEN_W - 4) {1'b0}}, walk_w_sum[5:2]};
  wire walk_w_sum_unused = ^walk_w_sum[1:0];
  wire [NPU_LEN_W-1:0] walk_w_term = walk_rows2 ? walk_w_r : {walk_w_r[NPU_LEN_W-2:0], 1'b0};
  wire [NPU_LEN_W-1:0] walk_a_term = {{(NPU_LEN_W - 4) {1'b0}}, walk_a_r, 1'b0};
  wire [NPU_LEN_W-1:0] walk_aw_max = (walk_a_term > walk_w_term) ? walk_a_term : walk_w_term;
  wire [NPU_LEN_W-1:0] walk_lmin = (walk_aw_max > WALK_LMIN_FLOOR) ? walk_aw_max : WALK_LMIN_FLOOR;

  // Locate the weight words of this chunk
  wire [OPF_WIDX_W-1:0] walk_k_ext = {{(OPF_WIDX_W - OPF_CHUNK_W) {1'b0}}, walk_k};
  wire [OPF_WIDX_W-1:0] walk_k_woff = cmd_dw ? (walk_k_ext << cmd_wgt16) :
      (walk_k_ext << (cmd_wgt16 ? 5 : 4));
  wire [OPF_WIDX_W-1:0] walk_chunk_start_w = walk_chunk_first ? walk_grp_wbase :
      walk_grp_wbase + walk_k_woff + {{(OPF_WIDX_W - 6) {1'b0}}, WALK_PARAM_WORDS};

  // Emit one step
  wire walk_run = (walk_state == WALK_RUN) && walk_cmd_valid && !cmd_flush;
  wire walk_emit = walk_run && walk_step_ready && (walk_row || walk_chunk_ready) &&
      (!walk_step_first_w || walk_pass_ready);
  wire walk_done = walk_emit && walk_pass_end && walk_cmd_last_pass;

  assign walk_step_valid = walk_run && (walk_row || walk_chunk_ready) &&
      (!walk_step_first_w || walk_pass_ready);
  assign walk_step_fc = cmd_fc;
  assign walk_step_dw = cmd_dw;
  assign walk_step_act16 = cmd_act16;
  assign walk_step_wgt16 = cmd_wgt16;
  assign walk_step_s2 = cmd_s2 && !cmd_fc;
  assign walk_step_row_ok = cmd_fc || walk_iy_inside;
  assign walk_step_need = walk_need_full ? {1'b1, {SPAD_ROWS_W{1'b0}}} :
      (walk_iy_inside ? {1'b0, walk_need_rows} : {(SPAD_ROWS_W + 1) {1'b0}});
  assign walk_step_addr = cmd_fc ? walk_addr_fc : walk_addr_conv;
  assign walk_step_ix0 = cmd_fc ? {OPF_POS_W{1'b0}} : walk_ix0;
  assign walk_step_in_w = cmd_in_w;
  assign walk_step_ncols = walk_ncols;
  assign walk_step_bank = cmd_fc ? walk_k[2:0] : walk_w0[2:0];
  assign walk_step_planes = walk_planes;
  assign walk_step_word_slot = cmd_dw ? (cmd_act16 ? {walk_g[0], 1'b0} : {1'b0, walk_g[0]}) : 2'd0;
  assign walk_step_plane_step = cmd_fc ? {{(LCTX_IN_NG_W - 1) {1'b0}}, 1'b1} : cmd_in_ng;
  assign walk_step_in_slot = cmd_in_slot;
  assign walk_step_in_ticket = cmd_in_ticket;
  assign walk_step_release = cmd_in_release && walk_pass_end && walk_cmd_last_pass;
  assign walk_step_tag = cmd_tag;
  assign walk_step_first = walk_step_first_w;
  assign walk_step_last = walk_pass_end;
  assign walk_step_acc = walk_row;
  assign walk_step_chunk_end = walk_row_last;
  assign walk_step_lmin = walk_lmin;
  assign walk_step_nf = walk_nf;
  assign walk_step_lane_hi = cmd_dw && walk_g[0];

  assign walk_chunk_valid = walk_emit && !walk_row;
  assign walk_chunk_start = walk_chunk_start_w;
  assign walk_chunk_words = walk_chunk_first ? walk_chunk_words_w + WALK_PARAM_WORDS :
      walk_chunk_words_w;
  assign walk_chunk_params = walk_chunk_first;
  assign walk_chunk_fc = cmd_fc;
  assign walk_chunk_slot = cmd_wgt_slot;
  assign walk_chunk_release = cmd_wgt_release && walk_chunk_last && walk_cmd_last_pass;
  assign walk_chunk_tag = cmd_tag;

  assign walk_cmd_pop = walk_done || ((walk_state != WALK_IDLE) && cmd_flush && walk_cmd_valid);

  // Build the pass record without its parameter words
  // The record carries the walked width rather than the context's, so the
  // post-processor ends a fully connected row on the width the walk used.
  reg [OPF_INFO_NPASS-1:0] walk_pass_r;
  always @(*) begin
    walk_pass_r = {OPF_INFO_NPASS{1'b0}};
    walk_pass_r[PASS_OUT16_LSB] = walk_cmd[CCMD_CTX_LSB+LCTX_OUT16_LSB];
    walk_pass_r[PASS_RELU_LSB] = walk_cmd[CCMD_CTX_LSB+LCTX_RELU_LSB];
    walk_pass_r[PASS_POOL_LSB] = walk_cmd[CCMD_CTX_LSB+LCTX_POOL_LSB];
    walk_pass_r[PASS_OUT_S2_LSB] = walk_cmd[CCMD_CTX_LSB+LCTX_OUT_S2_LSB];
    walk_pass_r[PASS_OUT_NG_LSB+:PASS_OUT_NG_W] =
        walk_cmd[CCMD_CTX_LSB+LCTX_OUT_NG_LSB+:LCTX_OUT_NG_W];
    walk_pass_r[PASS_OUT_WPP_LSB+:PASS_OUT_WPP_W] =
        walk_cmd[CCMD_CTX_LSB+LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W];
    walk_pass_r[PASS_OUT_RW_LSB+:PASS_OUT_RW_W] =
        walk_cmd[CCMD_CTX_LSB+LCTX_OUT_RW_LSB+:LCTX_OUT_RW_W];
    walk_pass_r[PASS_OUT_W_LSB+:PASS_OUT_W_W] = walk_out_w;
    walk_pass_r[PASS_OUT_H_LSB+:PASS_OUT_H_W] = walk_cmd[CCMD_CTX_LSB+LCTX_OUT_H_LSB+:LCTX_OUT_H_W];
    walk_pass_r[PASS_OUT_C_LSB+:PASS_OUT_C_W] = cmd_out_c;
    walk_pass_r[PASS_Y_LSB+:PASS_Y_W] = walk_yp;
    walk_pass_r[PASS_X0_LSB+:PASS_X0_W] = walk_x0;
    walk_pass_r[PASS_NROWS_LSB+:PASS_NROWS_W] = walk_rows2 ? 2'd2 : 2'd1;
    walk_pass_r[PASS_NCOLS_LSB+:PASS_NCOLS_W] = walk_ncols;
    walk_pass_r[PASS_F0_LSB+:PASS_F0_W] = walk_f0;
    walk_pass_r[PASS_NF_LSB+:PASS_NF_W] = walk_nf;
    walk_pass_r[PASS_OUT_SLOT_LSB+:PASS_OUT_SLOT_W] = walk_cmd[CCMD_OUT_SLOT_LSB+:CCMD_OUT_SLOT_W];
    walk_pass_r[PASS_OUT_TICKET_LSB+:PASS_OUT_TICKET_W] =
        walk_cmd[CCMD_OUT_TICKET_LSB+:CCMD_OUT_TICKET_W];
    walk_pass_r[PASS_CLAIM_LSB] = cmd_out_first && walk_first_pass;
    walk_pass_r[PASS_FILL_LSB] = cmd_out_last && walk_cmd_last_pass;
    walk_pass_r[PASS_OUT_ROW0_LSB+:PASS_OUT_ROW0_W] = walk_cmd[CCMD_OUT_ROW0_LSB+:CCMD_OUT_ROW0_W];
    walk_pass_r[PASS_TAG_LSB+:PASS_TAG_W] = cmd_tag;
    walk_pass_r[PASS_LAYER_LAST_LSB] = cmd_layer_last && walk_cmd_last_pass;
  end

  assign walk_pass_valid = walk_emit && walk_step_first_w;
  assign walk_pass = walk_pass_r;

  // Compute start values of a command
  wire [SPAD_ACT_AW-1:0] walk_y0s = cmd_s2 ? {cmd_y0[SPAD_ACT_AW-2:0], 1'b0} : cmd_y0;
  wire [SPAD_ACT_AW-1:0] walk_row_d = walk_y0s -
      {{(SPAD_ACT_AW - LCTX_PAD_T_W) {1'b0}}, cmd_pad_t} - cmd_in_row0;
  wire [OPF_POS_W-1:0] walk_y0_pos = cmd_s2 ? {1'b0, cmd_y0, 1'b0} : {2'b00, cmd_y0};
  wire [OPF_POS_W-1:0] walk_iy0 = walk_y0_pos - {{(OPF_POS_W - LCTX_PAD_T_W) {1'b0}}, cmd_pad_t};
  wire [OPF_POS_W-1:0] walk_row0_pos = {{(OPF_POS_W - CCMD_IN_ROW0_W) {1'b0}}, cmd_in_row0};
  // Keep the row count modulo 256, which is exact for a row inside a slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OPF_POS_W-1:0] walk_need0 = walk_iy0 - walk_row0_pos + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CCMD_Y0_W:0] walk_rows_eff = cmd_fc ? {{CCMD_Y0_W{1'b0}}, 1'b1} :
      {{(CCMD_Y0_W + 1 - CCMD_ROWS_W) {1'b0}}, cmd_rows};

  // Advance the loop nest
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_IDLE;
      walk_mul_count <= 3'd0;
      walk_mul_row_acc <= {SPAD_ACT_AW{1'b0}};
      walk_mul_row_mcand <= {SPAD_ACT_AW{1'b0}};
      walk_mul_row_mplier <= {LCTX_IN_RW_W{1'b0}};
      walk_mul_grp_acc <= {SPAD_ACT_AW{1'b0}};
      walk_mul_grp_mcand <= {SPAD_ACT_AW{1'b0}};
      walk_mul_grp_mplier <= {LCTX_IN_NG_W{1'b0}};
      walk_g <= {CCMD_G0_W{1'b0}};
      walk_g_end <= {CCMD_G0_W{1'b0}};
      walk_yp <= {CCMD_Y0_W{1'b0}};
      walk_y_end <= {(CCMD_Y0_W + 1) {1'b0}};
      walk_x0 <= {LCTX_OUT_W_W{1'b0}};
      walk_x0s <= {OPF_POS_W{1'b0}};
      walk_iy_pass <= {OPF_POS_W{1'b0}};
      walk_iy_start <= {OPF_POS_W{1'b0}};
      walk_need_pass <= {SPAD_ROWS_W{1'b0}};
      walk_need_start <= {SPAD_ROWS_W{1'b0}};
      walk_ky <= {LCTX_KH_W{1'b0}};
      walk_kx <= {LCTX_KW_W{1'b0}};
      walk_cg <= {LCTX_CPK_W{1'b0}};
      walk_k <= {OPF_CHUNK_W{1'b0}};
      walk_row <= 1'b0;
      walk_first_pass <= 1'b0;
      walk_grp_wbase <= {OPF_WIDX_W{1'b0}};
      walk_grp_ng <= {SPAD_ACT_AW{1'b0}};
      walk_rowbase_cmd <= {SPAD_ACT_AW{1'b0}};
      walk_rowbase_pass <= {SPAD_ACT_AW{1'b0}};
      walk_ky_off <= {SPAD_ACT_AW{1'b0}};
      walk_cg_off <= {SPAD_ACT_AW{1'b0}};
    end else if (cmd_clear) begin
      walk_state <= WALK_IDLE;
      walk_row   <= 1'b0;
    end else begin
      case (walk_state)
        WALK_IDLE: begin
          if (walk_cmd_valid && !cmd_flush) begin
            walk_state <= WALK_SETUP;
            walk_mul_count <= 3'd0;
            walk_mul_row_acc <= {SPAD_ACT_AW{1'b0}};
            walk_mul_row_mcand <= walk_row_d;
            walk_mul_row_mplier <= cmd_in_rw;
            walk_mul_grp_acc <= {SPAD_ACT_AW{1'b0}};
            walk_mul_grp_mcand <= cmd_g0[SPAD_ACT_AW-1:0];
            walk_mul_grp_mplier <= cmd_in_ng;
            walk_g <= cmd_g0;
            walk_g_end <= cmd_fc ? cmd_ngroups - 1'b1 :
                cmd_g0 + {{(CCMD_G0_W - CCMD_GROUPS_W) {1'b0}}, cmd_groups} - 1'b1;
            walk_yp <= cmd_y0;
            walk_y_end <= {1'b0, cmd_y0} + walk_rows_eff;
            walk_x0 <= {LCTX_OUT_W_W{1'b0}};
            walk_x0s <= {OPF_POS_W{1'b0}};
            walk_iy_pass <= walk_iy0;
            walk_iy_start <= walk_iy0;
            walk_need_pass <= walk_need0[SPAD_ROWS_W-1:0];
            walk_need_start <= walk_need0[SPAD_ROWS_W-1:0];
            walk_ky <= {LCTX_KH_W{1'b0}};
            walk_kx <= {LCTX_KW_W{1'b0}};
            walk_cg <= {LCTX_CPK_W{1'b0}};
            walk_k <= {OPF_CHUNK_W{1'b0}};
            walk_row <= 1'b0;
            walk_first_pass <= 1'b1;
            walk_grp_wbase <= {OPF_WIDX_W{1'b0}};
            walk_ky_off <= {SPAD_ACT_AW{1'b0}};
            walk_cg_off <= {SPAD_ACT_AW{1'b0}};
          end
        end

        // Form the row and group address products by shift and add
        WALK_SETUP: begin
          if (walk_mul_row_mplier[0]) walk_mul_row_acc <= walk_mul_row_acc + walk_mul_row_mcand;
          if (walk_mul_grp_mplier[0]) walk_mul_grp_acc <= walk_mul_grp_acc + walk_mul_grp_mcand;
          walk_mul_row_mcand <= {walk_mul_row_mcand[SPAD_ACT_AW-2:0], 1'b0};
          walk_mul_grp_mcand <= {walk_mul_grp_mcand[SPAD_ACT_AW-2:0], 1'b0};
          walk_mul_row_mplier <= {1'b0, walk_mul_row_mplier[LCTX_IN_RW_W-1:1]};
          walk_mul_grp_mplier <= {1'b0, walk_mul_grp_mplier[LCTX_IN_NG_W-1:1]};
          walk_mul_count <= walk_mul_count + 1'b1;
          if (cmd_flush) begin
            walk_state <= WALK_IDLE;
          end else if (walk_mul_count == WALK_MUL_LAST) begin
            walk_state <= WALK_RUN;
            walk_rowbase_cmd <= walk_mul_row_acc +
                (walk_mul_row_mplier[0] ? walk_mul_row_mcand : {SPAD_ACT_AW{1'b0}});
            walk_rowbase_pass <= walk_mul_row_acc +
                (walk_mul_row_mplier[0] ? walk_mul_row_mcand : {SPAD_ACT_AW{1'b0}});
            walk_grp_ng <= (walk_mul_grp_acc +
                (walk_mul_grp_mplier[0] ? walk_mul_grp_mcand : {SPAD_ACT_AW{1'b0}})) << cmd_act16;
          end
        end

        WALK_RUN: begin
          if (cmd_flush) begin
            walk_state <= WALK_IDLE;
            walk_row   <= 1'b0;
          end else if (walk_emit) begin
            if (!walk_row_last) begin
              walk_row <= 1'b1;
            end else if (!walk_chunk_last) begin
              walk_row <= 1'b0;
              walk_k   <= walk_k + 1'b1;
              if (!walk_cg_last) begin
                walk_cg <= walk_cg + 1'b1;
                walk_cg_off <= walk_cg_off + (walk_ng_ext << (cmd_act16 ? 2 : 1));
              end else begin
                walk_cg <= {LCTX_CPK_W{1'b0}};
                walk_cg_off <= {SPAD_ACT_AW{1'b0}};
                if (!walk_kx_last) begin
                  walk_kx <= walk_kx + 1'b1;
                end else begin
                  walk_kx <= {LCTX_KW_W{1'b0}};
                  walk_ky <= walk_ky + 1'b1;
                  walk_ky_off <= walk_ky_off + walk_rw_ext;
                end
              end
            end else begin
              walk_row <= 1'b0;
              walk_k <= {OPF_CHUNK_W{1'b0}};
              walk_cg <= {LCTX_CPK_W{1'b0}};
              walk_cg_off <= {SPAD_ACT_AW{1'b0}};
              walk_kx <= {LCTX_KW_W{1'b0}};
              walk_ky <= {LCTX_KH_W{1'b0}};
              walk_ky_off <= {SPAD_ACT_AW{1'b0}};
              walk_first_pass <= 1'b0;
              if (!walk_x_last) begin
                walk_x0  <= walk_x_next[LCTX_OUT_W_W-1:0];
                walk_x0s <= walk_x0s + (cmd_s2 ? 12'd16 : 12'd8);
              end else begin
                walk_x0  <= {LCTX_OUT_W_W{1'b0}};
                walk_x0s <= {OPF_POS_W{1'b0}};
                if (!walk_y_last) begin
                  walk_yp <= walk_yp_pair[CCMD_Y0_W-1:0];
                  walk_iy_pass <= walk_iy_pass + (cmd_s2 ? 12'd4 : 12'd2);
                  walk_need_pass <= walk_need_pass + (cmd_s2 ? 8'd4 : 8'd2);
                  walk_rowbase_pass <= walk_rowbase_pass + (walk_rw_ext << (cmd_s2 ? 2 : 1));
                end else begin
                  walk_yp <= cmd_y0;
                  walk_iy_pass <= walk_iy_start;
                  walk_need_pass <= walk_need_start;
                  walk_rowbase_pass <= walk_rowbase_cmd;
                  if (!walk_g_last) begin
                    walk_g <= walk_g + 1'b1;
                    walk_grp_wbase <= walk_grp_wbase +
                        {{(OPF_WIDX_W - LCTX_GROUP_WORDS_W) {1'b0}}, cmd_group_words};
                    walk_grp_ng <= walk_grp_ng + (walk_ng_ext << cmd_act16);
                  end else begin
                    walk_state <= WALK_IDLE;
                  end
                end
              end
            end
          end
        end

        default: walk_state <= WALK_IDLE;
      endcase
    end
  end

endmodule
