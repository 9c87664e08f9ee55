// Operand fetch

module wf_opf (
    clk,
    rst_n,
    cmd_cmp_valid,
    cmd_cmp_cmd,
    opf_cmp_ready,
    cmd_flush,
    cmd_clear,
    tok_act_use,
    tok_act_full,
    tok_act_rows,
    tok_wgt_full,
    opf_act_release,
    opf_wgt_release,
    opf_act_rd_en,
    opf_act_rd_addr,
    spad_act_rd_data,
    opf_wgt_rd_en,
    opf_wgt_rd_addr,
    spad_wgt_rd_data,
    opf_set_valid,
    tenc_set_ready,
    opf_set_act,
    opf_set_wgt,
    opf_set_wgt_reuse,
    opf_set_lmin,
    opf_set_acc,
    opf_set_first,
    opf_set_last,
    opf_set_row_mask,
    opf_set_col_mask,
    opf_set_tag,
    opf_pass_valid,
    opf_pass,
    post_pass_ready,
    opf_stat_wait_dma,
    opf_stat_tag
);

  // Include files carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OPF_CMD_DEPTH = 2;
  localparam integer OPF_STEP_DEPTH = 4;
  localparam integer OPF_CHUNK_DEPTH = 4;
  localparam integer OPF_PASS_DEPTH = 4;
  localparam integer OPF_ACT_DEPTH = 2;
  localparam integer OPF_WGT_DEPTH = 2;
  localparam integer OPF_POS_W = 12;
  localparam integer OPF_WIDX_W = LCTX_GROUP_WORDS_W + LCTX_NGROUPS_W;
  localparam integer OPF_ACT_W = NPU_COLS * 4 * SPAD_WORD_W;
  localparam integer OPF_WGT_W = 40 * SPAD_WORD_W;
  localparam integer OPF_NPASS_W = PASS_PARAMS_LSB;

  // Define step record fields for the output stage
  localparam integer INFO_FIRST = 0;
  localparam integer INFO_LAST = 1;
  localparam integer INFO_ACC = 2;
  localparam integer INFO_CHUNK_END = 3;
  localparam integer INFO_LMIN_LSB = 4;
  localparam integer INFO_NF_LSB = INFO_LMIN_LSB + NPU_LEN_W;
  localparam integer INFO_NCOLS_LSB = INFO_NF_LSB + 4;
  localparam integer INFO_LANE_HI = INFO_NCOLS_LSB + 4;
  localparam integer INFO_ACT16 = INFO_LANE_HI + 1;
  localparam integer INFO_WGT16 = INFO_ACT16 + 1;
  localparam integer INFO_DW = INFO_WGT16 + 1;
  localparam integer INFO_TAG_LSB = INFO_DW + 1;
  localparam integer INFO_W = INFO_TAG_LSB + NPU_TAG_W;

  // Define step record fields for the activation reader
  localparam integer STEP_FC = 0;
  localparam integer STEP_S2 = 1;
  localparam integer STEP_ROW_OK = 2;
  localparam integer STEP_NEED_LSB = 3;
  localparam integer STEP_ADDR_LSB = STEP_NEED_LSB + SPAD_ROWS_W + 1;
  localparam integer STEP_IX0_LSB = STEP_ADDR_LSB + SPAD_ACT_AW;
  localparam integer STEP_IN_W_LSB = STEP_IX0_LSB + OPF_POS_W;
  localparam integer STEP_NCOLS_LSB = STEP_IN_W_LSB + LCTX_IN_W_W;
  localparam integer STEP_BANK_LSB = STEP_NCOLS_LSB + 4;
  localparam integer STEP_PLANES_LSB = STEP_BANK_LSB + 3;
  localparam integer STEP_WSLOT_LSB = STEP_PLANES_LSB + 3;
  localparam integer STEP_PSTEP_LSB = STEP_WSLOT_LSB + 2;
  localparam integer STEP_SLOT_LSB = STEP_PSTEP_LSB + LCTX_IN_NG_W;
  localparam integer STEP_TICKET_LSB = STEP_SLOT_LSB + CCMD_IN_SLOT_W;
  localparam integer STEP_RELEASE = STEP_TICKET_LSB + CCMD_IN_TICKET_W;
  localparam integer STEP_TAG_LSB = STEP_RELEASE + 1;
  localparam integer STEP_INFO_LSB = STEP_TAG_LSB + NPU_TAG_W;
  localparam integer STEP_W = STEP_INFO_LSB + INFO_W;

  // Define chunk record fields
  localparam integer CHUNK_START_LSB = 0;
  localparam integer CHUNK_WORDS_LSB = CHUNK_START_LSB + OPF_WIDX_W;
  localparam integer CHUNK_PARAMS = CHUNK_WORDS_LSB + 6;
  localparam integer CHUNK_FC = CHUNK_PARAMS + 1;
  localparam integer CHUNK_SLOT = CHUNK_FC + 1;
  localparam integer CHUNK_RELEASE = CHUNK_SLOT + 1;
  localparam integer CHUNK_TAG_LSB = CHUNK_RELEASE + 1;
  localparam integer CHUNK_W = CHUNK_TAG_LSB + NPU_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire cmd_cmp_valid;
  input wire [CCMD_W-1:0] cmd_cmp_cmd;
  output wire opf_cmp_ready;
  input wire cmd_flush;
  input wire cmd_clear;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_act_rows;
  input wire [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  output wire [SPAD_ACT_SLOTS-1:0] opf_act_release;
  output wire [SPAD_WGT_SLOTS-1:0] opf_wgt_release;
  output wire [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  output wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr;
  input wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] spad_act_rd_data;
  output wire [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  output wire [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr;
  input wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] spad_wgt_rd_data;
  output wire opf_set_valid;
  input wire tenc_set_ready;
  output wire [NPU_COL_OPD_W-1:0] opf_set_act;
  output wire [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  output wire opf_set_wgt_reuse;
  output wire [NPU_LEN_W-1:0] opf_set_lmin;
  output wire opf_set_acc;
  output wire opf_set_first;
  output wire opf_set_last;
  output wire [NPU_ROWS-1:0] opf_set_row_mask;
  output wire [NPU_COLS-1:0] opf_set_col_mask;
  output wire [NPU_TAG_W-1:0] opf_set_tag;
  output wire opf_pass_valid;
  output wire [PASS_W-1:0] opf_pass;
  input wire post_pass_ready;
  output reg opf_stat_wait_dma;
  output reg [NPU_TAG_W-1:0] opf_stat_tag;

  // Issue every read in even cycles only, so no bank is read on two consecutive cycles
  // and the scratchpad keeps every other cycle for writes.
  reg opf_phase;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) opf_phase <= 1'b0;
    else opf_phase <= !opf_phase;
  end

  // Queue commands
  wire opf_cmd_valid;
  wire [CCMD_W-1:0] opf_cmd;
  wire opf_cmd_pop;
  wire [$clog2(OPF_CMD_DEPTH):0] opf_cmd_level;

  wf_fifo #(
      .WIDTH(CCMD_W),
      .DEPTH(OPF_CMD_DEPTH)
  ) u_cmd_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(cmd_cmp_valid),
      .wr_ready(opf_cmp_ready),
      .wr_data (cmd_cmp_cmd),
      .rd_valid(opf_cmd_valid),
      .rd_ready(opf_cmd_pop),
      .rd_data (opf_cmd),
      .level   (opf_cmd_level)
  );

  // Walk the loop nest
  wire opf_walk_step_valid;
  wire opf_walk_step_ready;
  wire opf_walk_fc;
  wire opf_walk_dw;
  wire opf_walk_act16;
  wire opf_walk_wgt16;
  wire opf_walk_s2;
  wire opf_walk_row_ok;
  wire [SPAD_ROWS_W:0] opf_walk_need;
  wire [SPAD_ACT_AW-1:0] opf_walk_addr;
  wire [OPF_POS_W-1:0] opf_walk_ix0;
  wire [LCTX_IN_W_W-1:0] opf_walk_in_w;
  wire [3:0] opf_walk_ncols;
  wire [2:0] opf_walk_bank;
  wire [2:0] opf_walk_planes;
  wire [1:0] opf_walk_word_slot;
  wire [LCTX_IN_NG_W-1:0] opf_walk_plane_step;
  wire [CCMD_IN_SLOT_W-1:0] opf_walk_in_slot;
  wire [CCMD_IN_TICKET_W-1:0] opf_walk_in_ticket;
  wire opf_walk_release;
  wire [NPU_TAG_W-1:0] opf_walk_tag;
  wire opf_walk_first;
  wire opf_walk_last;
  wire opf_walk_acc;
  wire opf_walk_chunk_end;
  wire [NPU_LEN_W-1:0] opf_walk_lmin;
  wire [3:0] opf_walk_nf;
  wire opf_walk_lane_hi;
  wire opf_walk_chunk_valid;
  wire opf_walk_chunk_ready;
  wire [OPF_WIDX_W-1:0] opf_walk_chunk_start;
  wire [5:0] opf_walk_chunk_words;
  wire opf_walk_chunk_params;
  wire opf_walk_chunk_fc;
  wire opf_walk_chunk_slot;
  wire opf_walk_chunk_release;
  wire [NPU_TAG_W-1:0] opf_walk_chunk_tag;
  wire opf_walk_pass_valid;
  wire opf_walk_pass_ready;
  wire [OPF_NPASS_W-1:0] opf_walk_pass;

  wf_opf_walk u_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_clear           (cmd_clear),
      .cmd_flush           (cmd_flush),
      .walk_cmd_valid      (opf_cmd_valid),
      .walk_cmd            (opf_cmd),
      .walk_cmd_pop        (opf_cmd_pop),
      .walk_step_valid     (opf_walk_step_valid),
      .walk_step_ready     (opf_walk_step_ready),
      .walk_step_fc        (opf_walk_fc),
      .walk_step_dw        (opf_walk_dw),
      .walk_step_act16     (opf_walk_act16),
      .walk_step_wgt16     (opf_walk_wgt16),
      .walk_step_s2        (opf_walk_s2),
      .walk_step_row_ok    (opf_walk_row_ok),
      .walk_step_need      (opf_walk_need),
      .walk_step_addr      (opf_walk_addr),
      .walk_step_ix0       (opf_walk_ix0),
      .walk_step_in_w      (opf_walk_in_w),
      .walk_step_ncols     (opf_walk_ncols),
      .walk_step_bank      (opf_walk_bank),
      .walk_step_planes    (opf_walk_planes),
      .walk_step_word_slot (opf_walk_word_slot),
      .walk_step_plane_step(opf_walk_plane_step),
      .walk_step_in_slot   (opf_walk_in_slot),
      .walk_step_in_ticket (opf_walk_in_ticket),
      .walk_step_release   (opf_walk_release),
      .walk_step_tag       (opf_walk_tag),
      .walk_step_first     (opf_walk_first),
      .walk_step_last      (opf_walk_last),
      .walk_step_acc       (opf_walk_acc),
      .walk_step_chunk_end (opf_walk_chunk_end),
      .walk_step_lmin      (opf_walk_lmin),
      .walk_step_nf        (opf_walk_nf),
      .walk_step_lane_hi   (opf_walk_lane_hi),
      .walk_chunk_valid    (opf_walk_chunk_valid),
      .walk_chunk_ready    (opf_walk_chunk_ready),
      .walk_chunk_start    (opf_walk_chunk_start),
      .walk_chunk_words    (opf_walk_chunk_words),
      .walk_chunk_params   (opf_walk_chunk_params),
      .walk_chunk_fc       (opf_walk_chunk_fc),
      .walk_chunk_slot     (opf_walk_chunk_slot),
      .walk_chunk_release  (opf_walk_chunk_release),
      .walk_chunk_tag      (opf_walk_chunk_tag),
      .walk_pass_valid     (opf_walk_pass_valid),
      .walk_pass_ready     (opf_walk_pass_ready),
      .walk_pass           (opf_walk_pass)
  );

  // Pack step records
  wire [INFO_W-1:0] opf_walk_info;
  assign opf_walk_info[INFO_FIRST] = opf_walk_first;
  assign opf_walk_info[INFO_LAST] = opf_walk_last;
  assign opf_walk_info[INFO_ACC] = opf_walk_acc;
  assign opf_walk_info[INFO_CHUNK_END] = opf_walk_chunk_end;
  assign opf_walk_info[INFO_LMIN_LSB+:NPU_LEN_W] = opf_walk_lmin;
  assign opf_walk_info[INFO_NF_LSB+:4] = opf_walk_nf;
  assign opf_walk_info[INFO_NCOLS_LSB+:4] = opf_walk_ncols;
  assign opf_walk_info[INFO_LANE_HI] = opf_walk_lane_hi;
  assign opf_walk_info[INFO_ACT16] = opf_walk_act16;
  assign opf_walk_info[INFO_WGT16] = opf_walk_wgt16;
  assign opf_walk_info[INFO_DW] = opf_walk_dw;
  assign opf_walk_info[INFO_TAG_LSB+:NPU_TAG_W] = opf_walk_tag;

  wire [STEP_W-1:0] opf_step_in;
  assign opf_step_in[STEP_FC] = opf_walk_fc;
  assign opf_step_in[STEP_S2] = opf_walk_s2;
  assign opf_step_in[STEP_ROW_OK] = opf_walk_row_ok;
  assign opf_step_in[STEP_NEED_LSB+:SPAD_ROWS_W+1] = opf_walk_need;
  assign opf_step_in[STEP_ADDR_LSB+:SPAD_ACT_AW] = opf_walk_addr;
  assign opf_step_in[STEP_IX0_LSB+:OPF_POS_W] = opf_walk_ix0;
  assign opf_step_in[STEP_IN_W_LSB+:LCTX_IN_W_W] = opf_walk_in_w;
  assign opf_step_in[STEP_NCOLS_LSB+:4] = opf_walk_ncols;
  assign opf_step_in[STEP_BANK_LSB+:3] = opf_walk_bank;
  assign opf_step_in[STEP_PLANES_LSB+:3] = opf_walk_planes;
  assign opf_step_in[STEP_WSLOT_LSB+:2] = opf_walk_word_slot;
  assign opf_step_in[STEP_PSTEP_LSB+:LCTX_IN_NG_W] = opf_walk_plane_step;
  assign opf_step_in[STEP_SLOT_LSB+:CCMD_IN_SLOT_W] = opf_walk_in_slot;
  assign opf_step_in[STEP_TICKET_LSB+:CCMD_IN_TICKET_W] = opf_walk_in_ticket;
  assign opf_step_in[STEP_RELEASE] = opf_walk_release;
  assign opf_step_in[STEP_TAG_LSB+:NPU_TAG_W] = opf_walk_tag;
  assign opf_step_in[STEP_INFO_LSB+:INFO_W] = opf_walk_info;

  // Queue steps
  wire opf_step_valid;
  wire opf_step_pop;
  wire [STEP_W-1:0] opf_step;
  wire [$clog2(OPF_STEP_DEPTH):0] opf_step_level;

  wf_fifo #(
      .WIDTH(STEP_W),
      .DEPTH(OPF_STEP_DEPTH)
  ) u_step_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(opf_walk_step_valid),
      .wr_ready(opf_walk_step_ready),
      .wr_data (opf_step_in),
      .rd_valid(opf_step_valid),
      .rd_ready(opf_step_pop),
      .rd_data (opf_step),
      .level   (opf_step_level)
  );

  // Queue weight chunks
  wire [CHUNK_W-1:0] opf_chunk_in;
  assign opf_chunk_in[CHUNK_START_LSB+:OPF_WIDX_W] = opf_walk_chunk_start;
  assign opf_chunk_in[CHUNK_WORDS_LSB+:6] = opf_walk_chunk_words;
  assign opf_chunk_in[CHUNK_PARAMS] = opf_walk_chunk_params;
  assign opf_chunk_in[CHUNK_FC] = opf_walk_chunk_fc;
  assign opf_chunk_in[CHUNK_SLOT] = opf_walk_chunk_slot;
  assign opf_chunk_in[CHUNK_RELEASE] = opf_walk_chunk_release;
  assign opf_chunk_in[CHUNK_TAG_LSB+:NPU_TAG_W] = opf_walk_chunk_tag;

  wire opf_chunk_valid;
  wire opf_chunk_pop;
  wire [CHUNK_W-1:0] opf_chunk;
  wire [$clog2(OPF_CHUNK_DEPTH):0] opf_chunk_level;

  wf_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(OPF_CHUNK_DEPTH)
  ) u_chunk_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(opf_walk_chunk_valid),
      .wr_ready(opf_walk_chunk_ready),
      .wr_data (opf_chunk_in),
      .rd_valid(opf_chunk_valid),
      .rd_ready(opf_chunk_pop),
      .rd_data (opf_chunk),
      .level   (opf_chunk_level)
  );

  // Queue pass records
  wire opf_pinfo_valid;
  wire opf_pinfo_pop;
  wire [OPF_NPASS_W-1:0] opf_pinfo;
  wire [$clog2(OPF_PASS_DEPTH):0] opf_pinfo_level;

  wf_fifo #(
      .WIDTH(OPF_NPASS_W),
      .DEPTH(OPF_PASS_DEPTH)
  ) u_pass_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (cmd_clear),
      .wr_valid(opf_walk_pass_valid),
      .wr_ready(opf_walk_pass_ready),
      .wr_data (opf_walk_pass),
      .rd_valid(opf_pinfo_valid),
      .rd_ready(opf_pinfo_pop),
      .rd_data (opf_pinfo),
      .level   (opf_pinfo_level)
  );

  // Read activations
  wire opf_act_valid;
  wire opf_act_pop;
  wire [INFO_W-1:0] opf_act_info;
  wire [OPF_ACT_W-1:0] opf_act_words;
  wire opf_act_wait;
  wire [NPU_TAG_W-1:0] opf_act_wait_tag;

  wf_opf_act #(
      .INFO_W(INFO_W),
      .DEPTH (OPF_ACT_DEPTH)
  ) u_act (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_clear          (cmd_clear),
      .cmd_flush          (cmd_flush),
      .act_issue          (opf_phase),
      .act_step_valid     (opf_step_valid),
      .act_step_pop       (opf_step_pop),
      .act_step_fc        (opf_step[STEP_FC]),
      .act_step_s2        (opf_step[STEP_S2]),
      .act_step_row_ok    (opf_step[STEP_ROW_OK]),
      .act_step_need      (opf_step[STEP_NEED_LSB+:SPAD_ROWS_W+1]),
      .act_step_addr      (opf_step[STEP_ADDR_LSB+:SPAD_ACT_AW]),
      .act_step_ix0       (opf_step[STEP_IX0_LSB+:OPF_POS_W]),
      .act_step_in_w      (opf_step[STEP_IN_W_LSB+:LCTX_IN_W_W]),
      .act_step_ncols     (opf_step[STEP_NCOLS_LSB+:4]),
      .act_step_bank      (opf_step[STEP_BANK_LSB+:3]),
      .act_step_planes    (opf_step[STEP_PLANES_LSB+:3]),
      .act_step_word_slot (opf_step[STEP_WSLOT_LSB+:2]),
      .act_step_plane_step(opf_step[STEP_PSTEP_LSB+:LCTX_IN_NG_W]),
      .act_step_in_slot   (opf_step[STEP_SLOT_LSB+:CCMD_IN_SLOT_W]),
      .act_step_in_ticket (opf_step[STEP_TICKET_LSB+:CCMD_IN_TICKET_W]),
      .act_step_release   (opf_step[STEP_RELEASE]),
      .act_step_tag       (opf_step[STEP_TAG_LSB+:NPU_TAG_W]),
      .act_step_info      (opf_step[STEP_INFO_LSB+:INFO_W]),
      .tok_act_use        (tok_act_use),
      .tok_act_full       (tok_act_full),
      .tok_act_rows       (tok_act_rows),
      .opf_act_rd_en      (opf_act_rd_en),
      .opf_act_rd_addr    (opf_act_rd_addr),
      .spad_act_rd_data   (spad_act_rd_data),
      .opf_act_release    (opf_act_release),
      .act_head_valid     (opf_act_valid),
      .act_head_pop       (opf_act_pop),
      .act_head_info      (opf_act_info),
      .act_head_words     (opf_act_words),
      .act_wait           (opf_act_wait),
      .act_wait_tag       (opf_act_wait_tag)
  );

  // Read weights
  wire opf_wgt_valid;
  wire opf_wgt_pop;
  wire [OPF_WGT_W-1:0] opf_wgt_words;
  wire opf_wgt_wait;
  wire [NPU_TAG_W-1:0] opf_wgt_wait_tag;

  wf_opf_wgt #(
      .DEPTH(OPF_WGT_DEPTH)
  ) u_wgt (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_clear        (cmd_clear),
      .cmd_flush        (cmd_flush),
      .wgt_issue        (opf_phase),
      .wgt_chunk_valid  (opf_chunk_valid),
      .wgt_chunk_pop    (opf_chunk_pop),
      .wgt_chunk_start  (opf_chunk[CHUNK_START_LSB+:OPF_WIDX_W]),
      .wgt_chunk_words  (opf_chunk[CHUNK_WORDS_LSB+:6]),
      .wgt_chunk_params (opf_chunk[CHUNK_PARAMS]),
      .wgt_chunk_fc     (opf_chunk[CHUNK_FC]),
      .wgt_chunk_slot   (opf_chunk[CHUNK_SLOT]),
      .wgt_chunk_release(opf_chunk[CHUNK_RELEASE]),
      .wgt_chunk_tag    (opf_chunk[CHUNK_TAG_LSB+:NPU_TAG_W]),
      .tok_wgt_full     (tok_wgt_full),
      .opf_wgt_rd_en    (opf_wgt_rd_en),
      .opf_wgt_rd_addr  (opf_wgt_rd_addr),
      .spad_wgt_rd_data (spad_wgt_rd_data),
      .opf_wgt_release  (opf_wgt_release),
      .wgt_head_valid   (opf_wgt_valid),
      .wgt_head_pop     (opf_wgt_pop),
      .wgt_head_words   (opf_wgt_words),
      .wgt_wait         (opf_wgt_wait),
      .wgt_wait_tag     (opf_wgt_wait_tag)
  );

  // Send sets and pass records
  wf_opf_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_clear        (cmd_clear),
      .cmd_flush        (cmd_flush),
      .out_act_valid    (opf_act_valid),
      .out_act_pop      (opf_act_pop),
      .out_act_words    (opf_act_words),
      .out_first        (opf_act_info[INFO_FIRST]),
      .out_last         (opf_act_info[INFO_LAST]),
      .out_acc          (opf_act_info[INFO_ACC]),
      .out_chunk_end    (opf_act_info[INFO_CHUNK_END]),
      .out_lmin         (opf_act_info[INFO_LMIN_LSB+:NPU_LEN_W]),
      .out_nf           (opf_act_info[INFO_NF_LSB+:4]),
      .out_ncols        (opf_act_info[INFO_NCOLS_LSB+:4]),
      .out_lane_hi      (opf_act_info[INFO_LANE_HI]),
      .out_act16        (opf_act_info[INFO_ACT16]),
      .out_wgt16        (opf_act_info[INFO_WGT16]),
      .out_dw           (opf_act_info[INFO_DW]),
      .out_tag          (opf_act_info[INFO_TAG_LSB+:NPU_TAG_W]),
      .out_wgt_valid    (opf_wgt_valid),
      .out_wgt_pop      (opf_wgt_pop),
      .out_wgt_words    (opf_wgt_words),
      .out_pass_valid   (opf_pinfo_valid),
      .out_pass_pop     (opf_pinfo_pop),
      .out_pass_info    (opf_pinfo),
      .opf_set_valid    (opf_set_valid),
      .tenc_set_ready   (tenc_set_ready),
      .opf_set_act      (opf_set_act),
      .opf_set_wgt      (opf_set_wgt),
      .opf_set_wgt_reuse(opf_set_wgt_reuse),
      .opf_set_lmin     (opf_set_lmin),
      .opf_set_acc      (opf_set_acc),
      .opf_set_first    (opf_set_first),
      .opf_set_last     (opf_set_last),
      .opf_set_row_mask (opf_set_row_mask),
      .opf_set_col_mask (opf_set_col_mask),
      .opf_set_tag      (opf_set_tag),
      .opf_pass_valid   (opf_pass_valid),
      .opf_pass         (opf_pass),
      .post_pass_ready  (post_pass_ready)
  );

  // Count token waits only while no set is offered, because a reader that runs ahead
  // into the next command does not stall the array.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opf_stat_wait_dma <= 1'b0;
      opf_stat_tag <= {NPU_TAG_W{1'b0}};
    end else if (cmd_clear) begin
      opf_stat_wait_dma <= 1'b0;
    end else begin
      opf_stat_wait_dma <= (opf_act_wait || opf_wgt_wait) && !opf_set_valid;
      if (opf_act_wait) opf_stat_tag <= opf_act_wait_tag;
      else if (opf_wgt_wait) opf_stat_tag <= opf_wgt_wait_tag;
      else if (opf_set_valid) opf_stat_tag <= opf_set_tag;
    end
  end

  wire opf_unused = ^{opf_cmd_level, opf_step_level, opf_chunk_level, opf_pinfo_level};

endmodule
