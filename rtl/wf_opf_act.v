// Operand fetch activation reader

module wf_opf_act (
    clk,
    rst_n,
    cmd_clear,
    cmd_flush,
    act_issue,
    act_step_valid,
    act_step_pop,
    act_step_fc,
    act_step_s2,
    act_step_row_ok,
    act_step_need,
    act_step_addr,
    act_step_ix0,
    act_step_in_w,
    act_step_ncols,
    act_step_bank,
    act_step_planes,
    act_step_word_slot,
    act_step_plane_step,
    act_step_in_slot,
    act_step_in_ticket,
    act_step_release,
    act_step_tag,
    act_step_info,
    tok_act_use,
    tok_act_full,
    tok_act_rows,
    opf_act_rd_en,
    opf_act_rd_addr,
    spad_act_rd_data,
    opf_act_release,
    act_head_valid,
    act_head_pop,
    act_head_info,
    act_head_words,
    act_wait,
    act_wait_tag
);

  parameter integer INFO_W = 8;
  parameter integer DEPTH = 2;

  // Include files carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACT_POS_W = 12;
  localparam integer ACT_ENT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer ACT_COL_WORDS = 4;
  localparam integer ACT_STEP_WORDS = NPU_COLS * ACT_COL_WORDS;
  localparam integer ACT_STEP_W = ACT_STEP_WORDS * SPAD_WORD_W;
  localparam [ACT_ENT_W:0] ACT_FULL = DEPTH[ACT_ENT_W:0];
  localparam integer ACT_LAST_I = DEPTH - 1;
  localparam [ACT_ENT_W-1:0] ACT_LAST_ENTRY = ACT_LAST_I[ACT_ENT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire cmd_flush;
  input wire act_issue;
  input wire act_step_valid;
  output wire act_step_pop;
  input wire act_step_fc;
  input wire act_step_s2;
  input wire act_step_row_ok;
  input wire [SPAD_ROWS_W:0] act_step_need;
  input wire [SPAD_ACT_AW-1:0] act_step_addr;
  input wire [ACT_POS_W-1:0] act_step_ix0;
  input wire [LCTX_IN_W_W-1:0] act_step_in_w;
  input wire [3:0] act_step_ncols;
  input wire [2:0] act_step_bank;
  input wire [2:0] act_step_planes;
  input wire [1:0] act_step_word_slot;
  input wire [LCTX_IN_NG_W-1:0] act_step_plane_step;
  input wire [CCMD_IN_SLOT_W-1:0] act_step_in_slot;
  input wire [CCMD_IN_TICKET_W-1:0] act_step_in_ticket;
  input wire act_step_release;
  input wire [NPU_TAG_W-1:0] act_step_tag;
  input wire [INFO_W-1:0] act_step_info;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_act_rows;
  output reg [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  output reg [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr;
  input wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] spad_act_rd_data;
  output reg [SPAD_ACT_SLOTS-1:0] opf_act_release;
  output wire act_head_valid;
  input wire act_head_pop;
  output wire [INFO_W-1:0] act_head_info;
  output wire [ACT_STEP_W-1:0] act_head_words;
  output wire act_wait;
  output wire [NPU_TAG_W-1:0] act_wait_tag;

  integer c;
  integer b;
  integer e;

  // Hold the step being issued
  reg act_busy_s1;
  reg act_fc_s1;
  reg [SPAD_ACT_AW-1:0] act_plane_addr_s1;
  reg [NPU_COLS*SPAD_ACT_AW-1:0] act_colterm_s1;
  reg [NPU_COLS-1:0] act_colok_s1;
  reg [2:0] act_bank0_s1;
  reg [2:0] act_planes_s1;
  reg [1:0] act_plane_s1;
  reg [1:0] act_word_slot_s1;
  reg [LCTX_IN_NG_W-1:0] act_plane_step_s1;
  reg [CCMD_IN_SLOT_W-1:0] act_slot_s1;
  reg [CCMD_IN_TICKET_W-1:0] act_ticket_s1;
  reg act_release_s1;
  reg [SPAD_ROWS_W:0] act_need_s1;
  reg [NPU_TAG_W-1:0] act_tag_s1;
  reg [ACT_ENT_W-1:0] act_entry_s1;

  // Track requests until data returns in stage 4
  reg act_valid_s2;
  reg [ACT_ENT_W-1:0] act_entry_s2;
  reg [1:0] act_jj_s2;
  reg [2:0] act_rot_s2;
  reg [NPU_COLS-1:0] act_colmask_s2;
  reg act_last_s2;
  reg act_release_s2;
  reg [CCMD_IN_SLOT_W-1:0] act_slot_s2;
  reg act_valid_s3;
  reg [ACT_ENT_W-1:0] act_entry_s3;
  reg [1:0] act_jj_s3;
  reg [2:0] act_rot_s3;
  reg [NPU_COLS-1:0] act_colmask_s3;
  reg act_last_s3;
  reg act_release_s3;
  reg [CCMD_IN_SLOT_W-1:0] act_slot_s3;
  reg act_valid_s4;
  reg [ACT_ENT_W-1:0] act_entry_s4;
  reg [1:0] act_jj_s4;
  reg [2:0] act_rot_s4;
  reg [NPU_COLS-1:0] act_colmask_s4;
  reg act_last_s4;
  reg act_release_s4;
  reg [CCMD_IN_SLOT_W-1:0] act_slot_s4;

  // Buffer assembled steps, entry after entry
  reg [DEPTH*ACT_STEP_W-1:0] act_buf_data;
  reg [DEPTH*ACT_STEP_WORDS-1:0] act_buf_mask;
  reg [INFO_W-1:0] act_buf_info[0:DEPTH-1];
  reg [DEPTH-1:0] act_buf_done;
  reg [ACT_ENT_W-1:0] act_wr_ptr;
  reg [ACT_ENT_W-1:0] act_rd_ptr;
  reg [ACT_ENT_W:0] act_count;

  // Check the input slot token and the landed rows. The step that releases the slot
  // waits for the fill, so that a release never comes before it.
  wire [SPAD_TICKET_W-1:0] act_use_sel = tok_act_use[act_slot_s1*SPAD_TICKET_W+:SPAD_TICKET_W];
  wire [SPAD_ROWS_W-1:0] act_rows_sel = tok_act_rows[act_slot_s1*SPAD_ROWS_W+:SPAD_ROWS_W];
  wire act_rows_ok = !act_release_s1 && !act_need_s1[SPAD_ROWS_W] &&
      (act_rows_sel >= act_need_s1[SPAD_ROWS_W-1:0]);
  wire act_tok_ok = (act_use_sel == act_ticket_s1) && (tok_act_full[act_slot_s1] || act_rows_ok);

  wire [1:0] act_plane_end = (act_planes_s1 <= 3'd1) ? 2'd0 : act_planes_s1[1:0] - 2'd1;
  wire act_plane_last = (act_plane_s1 == act_plane_end);
  wire act_fire = act_busy_s1 && act_issue && act_tok_ok && !cmd_flush;
  wire act_entry_free = (act_count != ACT_FULL) || act_head_pop;
  wire act_load = act_step_valid && act_entry_free && !cmd_flush &&
      (!act_busy_s1 || (act_fire && act_plane_last));

  assign act_step_pop = act_load;
  assign act_wait = act_busy_s1 && !act_tok_ok;
  assign act_wait_tag = act_tag_s1;

  // Place the columns of a new step
  reg [ACT_POS_W-1:0] act_ix;
  reg [NPU_COLS-1:0] act_colok_new;
  reg [NPU_COLS*SPAD_ACT_AW-1:0] act_colterm_new;
  wire [2:0] act_ix0_bank = act_step_s2 ? act_step_ix0[3:1] : act_step_ix0[2:0];
  wire [2:0] act_bank0_new = act_step_fc ? act_step_bank : act_ix0_bank + act_step_bank;

  always @(*) begin
    act_colok_new   = {NPU_COLS{1'b0}};
    act_colterm_new = {(NPU_COLS * SPAD_ACT_AW) {1'b0}};
    for (c = 0; c < NPU_COLS; c = c + 1) begin
      act_ix = act_step_ix0 + (act_step_s2 ? {c[ACT_POS_W-2:0], 1'b0} : c[ACT_POS_W-1:0]);
      act_colok_new[c] = (c < act_step_ncols) && act_step_row_ok && !act_ix[ACT_POS_W-1] &&
          (act_ix < {{(ACT_POS_W - LCTX_IN_W_W) {1'b0}}, act_step_in_w});
      if (act_step_s2) begin
        act_colterm_new[c*SPAD_ACT_AW+:SPAD_ACT_AW] = {1'b0, act_ix[ACT_POS_W-1:4], act_ix[0]};
      end else begin
        act_colterm_new[c*SPAD_ACT_AW+:SPAD_ACT_AW] = {1'b0, act_ix[ACT_POS_W-1:3]};
      end
    end
    if (act_step_fc) begin
      act_colok_new   = {{(NPU_COLS - 1) {1'b0}}, 1'b1};
      act_colterm_new = {(NPU_COLS * SPAD_ACT_AW) {1'b0}};
    end
  end

  // Map the columns of this plane onto banks
  wire [2:0] act_rot = act_fc_s1 ? act_bank0_s1 : act_bank0_s1 + {1'b0, act_plane_s1};
  wire act_plane_ok = ({1'b0, act_plane_s1} < act_planes_s1);
  reg [2:0] act_col_of_bank;
  reg [SPAD_ACT_BANKS-1:0] act_en_new;
  reg [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] act_addr_new;

  always @(*) begin
    act_en_new   = {SPAD_ACT_BANKS{1'b0}};
    act_addr_new = {(SPAD_ACT_BANKS * SPAD_ACT_AW) {1'b0}};
    for (b = 0; b < SPAD_ACT_BANKS; b = b + 1) begin
      act_col_of_bank = b[2:0] - act_rot;
      act_en_new[b] = act_colok_s1[act_col_of_bank] && act_plane_ok;
      act_addr_new[b*SPAD_ACT_AW+:SPAD_ACT_AW] = act_plane_addr_s1 +
          act_colterm_s1[act_col_of_bank*SPAD_ACT_AW+:SPAD_ACT_AW];
    end
  end

  // Step issue and read requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_busy_s1 <= 1'b0;
      act_fc_s1 <= 1'b0;
      act_plane_addr_s1 <= {SPAD_ACT_AW{1'b0}};
      act_colterm_s1 <= {(NPU_COLS * SPAD_ACT_AW) {1'b0}};
      act_colok_s1 <= {NPU_COLS{1'b0}};
      act_bank0_s1 <= 3'd0;
      act_planes_s1 <= 3'd0;
      act_plane_s1 <= 2'd0;
      act_word_slot_s1 <= 2'd0;
      act_plane_step_s1 <= {LCTX_IN_NG_W{1'b0}};
      act_slot_s1 <= {CCMD_IN_SLOT_W{1'b0}};
      act_ticket_s1 <= {CCMD_IN_TICKET_W{1'b0}};
      act_release_s1 <= 1'b0;
      act_need_s1 <= {(SPAD_ROWS_W + 1) {1'b0}};
      act_tag_s1 <= {NPU_TAG_W{1'b0}};
      act_entry_s1 <= {ACT_ENT_W{1'b0}};
      opf_act_rd_en <= {SPAD_ACT_BANKS{1'b0}};
      opf_act_rd_addr <= {(SPAD_ACT_BANKS * SPAD_ACT_AW) {1'b0}};
      act_valid_s2 <= 1'b0;
      act_entry_s2 <= {ACT_ENT_W{1'b0}};
      act_jj_s2 <= 2'd0;
      act_rot_s2 <= 3'd0;
      act_colmask_s2 <= {NPU_COLS{1'b0}};
      act_last_s2 <= 1'b0;
      act_release_s2 <= 1'b0;
      act_slot_s2 <= {CCMD_IN_SLOT_W{1'b0}};
    end else if (cmd_clear) begin
      act_busy_s1   <= 1'b0;
      opf_act_rd_en <= {SPAD_ACT_BANKS{1'b0}};
      act_valid_s2  <= 1'b0;
    end else begin
      if (act_load) begin
        act_busy_s1 <= 1'b1;
        act_fc_s1 <= act_step_fc;
        act_plane_addr_s1 <= act_step_addr;
        act_colterm_s1 <= act_colterm_new;
        act_colok_s1 <= act_colok_new;
        act_bank0_s1 <= act_bank0_new;
        act_planes_s1 <= act_step_planes;
        act_plane_s1 <= 2'd0;
        act_word_slot_s1 <= act_step_word_slot;
        act_plane_step_s1 <= act_step_plane_step;
        act_slot_s1 <= act_step_in_slot;
        act_ticket_s1 <= act_step_in_ticket;
        act_release_s1 <= act_step_release;
        act_need_s1 <= act_step_need;
        act_tag_s1 <= act_step_tag;
        act_entry_s1 <= act_wr_ptr;
      end else if (act_fire) begin
        if (act_plane_last) begin
          act_busy_s1 <= 1'b0;
        end else begin
          act_plane_s1 <= act_plane_s1 + 2'd1;
          act_plane_addr_s1 <= act_plane_addr_s1 +
              {{(SPAD_ACT_AW - LCTX_IN_NG_W) {1'b0}}, act_plane_step_s1};
        end
      end

      opf_act_rd_en <= act_fire ? act_en_new : {SPAD_ACT_BANKS{1'b0}};
      if (act_fire) opf_act_rd_addr <= act_addr_new;

      act_valid_s2 <= act_fire;
      if (act_fire) begin
        act_entry_s2 <= act_entry_s1;
        act_jj_s2 <= act_word_slot_s1 + act_plane_s1;
        act_rot_s2 <= act_rot;
        act_colmask_s2 <= act_plane_ok ? act_colok_s1 : {NPU_COLS{1'b0}};
        act_last_s2 <= act_plane_last;
        act_release_s2 <= act_plane_last && act_release_s1;
        act_slot_s2 <= act_slot_s1;
      end
    end
  end

  // Carry the request tags to the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_s3 <= 1'b0;
      act_entry_s3 <= {ACT_ENT_W{1'b0}};
      act_jj_s3 <= 2'd0;
      act_rot_s3 <= 3'd0;
      act_colmask_s3 <= {NPU_COLS{1'b0}};
      act_last_s3 <= 1'b0;
      act_release_s3 <= 1'b0;
      act_slot_s3 <= {CCMD_IN_SLOT_W{1'b0}};
      act_valid_s4 <= 1'b0;
      act_entry_s4 <= {ACT_ENT_W{1'b0}};
      act_jj_s4 <= 2'd0;
      act_rot_s4 <= 3'd0;
      act_colmask_s4 <= {NPU_COLS{1'b0}};
      act_last_s4 <= 1'b0;
      act_release_s4 <= 1'b0;
      act_slot_s4 <= {CCMD_IN_SLOT_W{1'b0}};
      opf_act_release <= {SPAD_ACT_SLOTS{1'b0}};
    end else if (cmd_clear) begin
      act_valid_s3 <= 1'b0;
      act_valid_s4 <= 1'b0;
      opf_act_release <= {SPAD_ACT_SLOTS{1'b0}};
    end else begin
      act_valid_s3 <= act_valid_s2;
      act_entry_s3 <= act_entry_s2;
      act_jj_s3 <= act_jj_s2;
      act_rot_s3 <= act_rot_s2;
      act_colmask_s3 <= act_colmask_s2;
      act_last_s3 <= act_last_s2;
      act_release_s3 <= act_release_s2;
      act_slot_s3 <= act_slot_s2;
      act_valid_s4 <= act_valid_s3;
      act_entry_s4 <= act_entry_s3;
      act_jj_s4 <= act_jj_s3;
      act_rot_s4 <= act_rot_s3;
      act_colmask_s4 <= act_colmask_s3;
      act_last_s4 <= act_last_s3;
      act_release_s4 <= act_release_s3;
      act_slot_s4 <= act_slot_s3;
      opf_act_release <= (act_valid_s4 && act_release_s4) ?
          ({{(SPAD_ACT_SLOTS - 1) {1'b0}}, 1'b1} << act_slot_s4) : {SPAD_ACT_SLOTS{1'b0}};
    end
  end

  // Rotate read data into the columns in three steps of one, two and four banks
  wire [NPU_COLS*SPAD_WORD_W-1:0] act_rot_by1 = act_rot_s4[0] ?
      {spad_act_rd_data[0+:SPAD_WORD_W], spad_act_rd_data[SPAD_WORD_W+:7*SPAD_WORD_W]} :
      spad_act_rd_data;
  wire [NPU_COLS*SPAD_WORD_W-1:0] act_rot_by2 = act_rot_s4[1] ?
      {act_rot_by1[0+:2*SPAD_WORD_W], act_rot_by1[2*SPAD_WORD_W+:6*SPAD_WORD_W]} :
      act_rot_by1;
  wire [NPU_COLS*SPAD_WORD_W-1:0] act_rot_data = act_rot_s4[2] ?
      {act_rot_by2[0+:4*SPAD_WORD_W], act_rot_by2[4*SPAD_WORD_W+:4*SPAD_WORD_W]} :
      act_rot_by2;

  // Write each word in place. Word {c, jj} of an entry only ever takes column c.
  reg [DEPTH*ACT_STEP_WORDS-1:0] act_word_wr;
  reg [ACT_STEP_WORDS-1:0] act_mask_set;
  always @(*) begin
    for (c = 0; c < NPU_COLS; c = c + 1) begin
      for (b = 0; b < ACT_COL_WORDS; b = b + 1) begin
        act_mask_set[c*ACT_COL_WORDS+b] = act_colmask_s4[c] && (act_jj_s4 == b[1:0]);
      end
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      act_word_wr[e*ACT_STEP_WORDS+:ACT_STEP_WORDS] =
          (act_valid_s4 && (act_entry_s4 == e[ACT_ENT_W-1:0])) ?
          act_mask_set : {ACT_STEP_WORDS{1'b0}};
    end
  end

  genvar n;
  generate
    for (n = 0; n < DEPTH * ACT_STEP_WORDS; n = n + 1) begin : gen_word
      localparam integer COL = (n % ACT_STEP_WORDS) / ACT_COL_WORDS;
      always @(posedge clk) begin
        if (act_word_wr[n]) begin
          act_buf_data[n*SPAD_WORD_W+:SPAD_WORD_W] <= act_rot_data[COL*SPAD_WORD_W+:SPAD_WORD_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (act_load) act_buf_info[act_wr_ptr] <= act_step_info;
  end

  // Track entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_wr_ptr <= {ACT_ENT_W{1'b0}};
      act_rd_ptr <= {ACT_ENT_W{1'b0}};
      act_count <= {(ACT_ENT_W + 1) {1'b0}};
      act_buf_done <= {DEPTH{1'b0}};
      act_buf_mask <= {(DEPTH * ACT_STEP_WORDS) {1'b0}};
    end else if (cmd_clear) begin
      act_wr_ptr <= {ACT_ENT_W{1'b0}};
      act_rd_ptr <= {ACT_ENT_W{1'b0}};
      act_count <= {(ACT_ENT_W + 1) {1'b0}};
      act_buf_done <= {DEPTH{1'b0}};
    end else begin
      if (act_load) begin
        act_wr_ptr <= (act_wr_ptr == ACT_LAST_ENTRY) ? {ACT_ENT_W{1'b0}} : act_wr_ptr + 1'b1;
        act_buf_done[act_wr_ptr] <= 1'b0;
      end
      if (act_head_pop) begin
        act_rd_ptr <= (act_rd_ptr == ACT_LAST_ENTRY) ? {ACT_ENT_W{1'b0}} : act_rd_ptr + 1'b1;
      end
      if (act_load && !act_head_pop) act_count <= act_count + 1'b1;
      else if (!act_load && act_head_pop) act_count <= act_count - 1'b1;
      if (act_valid_s4 && act_last_s4) act_buf_done[act_entry_s4] <= 1'b1;

      // Clear the mask of a new entry, then collect the words written
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (act_load && (act_wr_ptr == e[ACT_ENT_W-1:0])) begin
          act_buf_mask[e*ACT_STEP_WORDS+:ACT_STEP_WORDS] <= {ACT_STEP_WORDS{1'b0}};
        end else begin
          act_buf_mask[e*ACT_STEP_WORDS+:ACT_STEP_WORDS] <=
              act_buf_mask[e*ACT_STEP_WORDS+:ACT_STEP_WORDS] |
              act_word_wr[e*ACT_STEP_WORDS+:ACT_STEP_WORDS];
        end
      end
    end
  end

  // Present the oldest step with unread words at zero
  wire [ACT_STEP_W-1:0] act_head_data = act_buf_data[act_rd_ptr*ACT_STEP_W+:ACT_STEP_W];
  wire [ACT_STEP_WORDS-1:0] act_head_mask = act_buf_mask[act_rd_ptr*ACT_STEP_WORDS+:ACT_STEP_WORDS];

  generate
    for (n = 0; n < ACT_STEP_WORDS; n = n + 1) begin : gen_head
      assign act_head_words[n*SPAD_WORD_W+:SPAD_WORD_W] =
          act_head_data[n*SPAD_WORD_W+:SPAD_WORD_W] & {SPAD_WORD_W{act_head_mask[n]}};
    end
  endgenerate

  assign act_head_valid = (act_count != {(ACT_ENT_W + 1) {1'b0}}) && act_buf_done[act_rd_ptr];
  assign act_head_info  = act_buf_info[act_rd_ptr];

endmodule
