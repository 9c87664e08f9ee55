// Operand fetch weight reader

module wf_opf_wgt (
    clk,
    rst_n,
    cmd_clear,
    cmd_flush,
    wgt_issue,
    wgt_chunk_valid,
    wgt_chunk_pop,
    wgt_chunk_start,
    wgt_chunk_words,
    wgt_chunk_params,
    wgt_chunk_fc,
    wgt_chunk_slot,
    wgt_chunk_release,
    wgt_chunk_tag,
    tok_wgt_full,
    opf_wgt_rd_en,
    opf_wgt_rd_addr,
    spad_wgt_rd_data,
    opf_wgt_release,
    wgt_head_valid,
    wgt_head_pop,
    wgt_head_words,
    wgt_wait,
    wgt_wait_tag
);

  parameter integer DEPTH = 2;

  // Include files carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WGT_IDX_W = LCTX_GROUP_WORDS_W + LCTX_NGROUPS_W;
  localparam integer WGT_Q_W = WGT_IDX_W - 2;
  localparam integer WGT_ENT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer WGT_PARAM_WORDS = 8;
  localparam integer WGT_BUF_WORDS = WGT_PARAM_WORDS + 32;
  localparam integer WGT_BUF_W = WGT_BUF_WORDS * SPAD_WORD_W;
  localparam integer WGT_SLOT_AW = SPAD_WGT_AW - 1;
  localparam [2:0] WGT_HOLD_CYCLES = 3'd6;
  localparam [WGT_ENT_W:0] WGT_FULL = DEPTH[WGT_ENT_W:0];
  localparam integer WGT_LAST_I = DEPTH - 1;
  localparam [WGT_ENT_W-1:0] WGT_LAST_ENTRY = WGT_LAST_I[WGT_ENT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire cmd_flush;
  input wire wgt_issue;
  input wire wgt_chunk_valid;
  output wire wgt_chunk_pop;
  input wire [WGT_IDX_W-1:0] wgt_chunk_start;
  input wire [5:0] wgt_chunk_words;
  input wire wgt_chunk_params;
  input wire wgt_chunk_fc;
  input wire wgt_chunk_slot;
  input wire wgt_chunk_release;
  input wire [NPU_TAG_W-1:0] wgt_chunk_tag;
  input wire [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  output reg [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  output reg [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr;
  input wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] spad_wgt_rd_data;
  output reg [SPAD_WGT_SLOTS-1:0] opf_wgt_release;
  output wire wgt_head_valid;
  input wire wgt_head_pop;
  output wire [WGT_BUF_W-1:0] wgt_head_words;
  output wire wgt_wait;
  output wire [NPU_TAG_W-1:0] wgt_wait_tag;

  integer b;
  integer s;

  // Hold the chunk being issued
  reg wgt_busy_s1;
  reg wgt_fc_s1;
  reg wgt_slot_s1;
  reg wgt_release_s1;
  reg [NPU_TAG_W-1:0] wgt_tag_s1;
  reg [WGT_ENT_W-1:0] wgt_entry_s1;
  reg [1:0] wgt_lo_s1;
  reg [5:0] wgt_words_s1;
  reg [3:0] wgt_win_s1;
  reg [3:0] wgt_win_last_s1;
  reg [1:0] wgt_last_bank_s1;
  reg [5:0] wgt_off_s1;
  reg [WGT_Q_W-1:0] wgt_q_s1;
  reg [WGT_Q_W-1:0] wgt_q1_s1;

  // Track requests until data returns in stage 4
  reg wgt_valid_s2;
  reg [WGT_ENT_W-1:0] wgt_entry_s2;
  reg [5:0] wgt_base_s2;
  reg [1:0] wgt_lo_s2;
  reg [SPAD_WGT_BANKS-1:0] wgt_mask_s2;
  reg wgt_last_s2;
  reg [SPAD_WGT_SLOTS-1:0] wgt_rel_s2;
  reg wgt_valid_s3;
  reg [WGT_ENT_W-1:0] wgt_entry_s3;
  reg [5:0] wgt_base_s3;
  reg [1:0] wgt_lo_s3;
  reg [SPAD_WGT_BANKS-1:0] wgt_mask_s3;
  reg wgt_last_s3;
  reg [SPAD_WGT_SLOTS-1:0] wgt_rel_s3;
  reg wgt_valid_s4;
  reg [WGT_ENT_W-1:0] wgt_entry_s4;
  reg [5:0] wgt_base_s4;
  reg [1:0] wgt_lo_s4;
  reg [SPAD_WGT_BANKS-1:0] wgt_mask_s4;
  reg wgt_last_s4;
  reg [SPAD_WGT_SLOTS-1:0] wgt_rel_s4;

  // Buffer assembled chunks, entry after entry
  reg [DEPTH*WGT_BUF_W-1:0] wgt_buf_data;
  reg [DEPTH-1:0] wgt_buf_done;
  reg [WGT_ENT_W-1:0] wgt_wr_ptr;
  reg [WGT_ENT_W-1:0] wgt_rd_ptr;
  reg [WGT_ENT_W:0] wgt_count;

  // Block a slot for a few cycles after its release, so a full flag that has not yet
  // cleared is never taken for the next fill.
  reg [2:0] wgt_hold[0:SPAD_WGT_SLOTS-1];
  reg [SPAD_WGT_SLOTS-1:0] wgt_full_ok;

  always @(*) begin
    for (s = 0; s < SPAD_WGT_SLOTS; s = s + 1) begin
      wgt_full_ok[s] = tok_wgt_full[s] && (wgt_hold[s] == 3'd0);
    end
  end

  // Place the words of this window on banks. A window covers four consecutive words, one
  // per bank, and a bank whose word lies past the chunk is left idle to stay inside the
  // loaded words.
  reg [1:0] wgt_rot;
  reg [5:0] wgt_offset;
  reg [WGT_Q_W-1:0] wgt_q_bank;
  reg [SPAD_WGT_BANKS-1:0] wgt_act;
  reg [SPAD_WGT_BANKS-1:0] wgt_bank_slot;
  reg [SPAD_WGT_BANKS-1:0] wgt_bank_end;
  reg [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] wgt_addr_new;
  reg wgt_tok_ok;

  always @(*) begin
    wgt_tok_ok = 1'b1;
    wgt_act = {SPAD_WGT_BANKS{1'b0}};
    wgt_bank_slot = {SPAD_WGT_BANKS{1'b0}};
    wgt_bank_end = {SPAD_WGT_BANKS{1'b0}};
    wgt_addr_new = {(SPAD_WGT_BANKS * SPAD_WGT_AW) {1'b0}};
    for (b = 0; b < SPAD_WGT_BANKS; b = b + 1) begin
      wgt_rot = b[1:0] - wgt_lo_s1;
      wgt_offset = {wgt_win_s1, 2'b00} + {4'd0, wgt_rot};
      wgt_act[b] = (wgt_offset < wgt_words_s1);
      wgt_q_bank = (b[1:0] >= wgt_lo_s1) ? wgt_q_s1 : wgt_q1_s1;
      wgt_bank_slot[b] = wgt_fc_s1 ? (wgt_slot_s1 ^ wgt_q_bank[WGT_SLOT_AW]) : wgt_slot_s1;
      wgt_bank_end[b] = (wgt_q_bank[WGT_SLOT_AW-1:0] == {WGT_SLOT_AW{1'b1}});
      wgt_addr_new[b*SPAD_WGT_AW+:SPAD_WGT_AW] = {wgt_bank_slot[b], wgt_q_bank[WGT_SLOT_AW-1:0]};
      if (wgt_act[b] && !wgt_full_ok[wgt_bank_slot[b]]) wgt_tok_ok = 1'b0;
    end
  end

  wire wgt_win_last = (wgt_win_s1 == wgt_win_last_s1);
  wire wgt_fire = wgt_busy_s1 && wgt_issue && wgt_tok_ok && !cmd_flush;
  wire wgt_entry_free = (wgt_count != WGT_FULL) || wgt_head_pop;
  wire wgt_load = wgt_chunk_valid && wgt_entry_free && !cmd_flush &&
      (!wgt_busy_s1 || (wgt_fire && wgt_win_last));

  // Release a stream segment once its last word is read
  wire wgt_cross = wgt_fc_s1 && wgt_act[SPAD_WGT_BANKS-1] && wgt_bank_end[SPAD_WGT_BANKS-1];
  wire wgt_end_rel = wgt_win_last && wgt_release_s1 && !(wgt_cross && (wgt_last_bank_s1 == 2'd3));
  wire [SPAD_WGT_SLOTS-1:0] wgt_rel_new =
      (wgt_cross ? (2'b01 << wgt_bank_slot[SPAD_WGT_BANKS-1]) : 2'b00) |
      (wgt_end_rel ? (2'b01 << wgt_bank_slot[wgt_last_bank_s1]) : 2'b00);

  assign wgt_chunk_pop = wgt_load;
  assign wgt_wait = wgt_busy_s1 && !wgt_tok_ok;
  assign wgt_wait_tag = wgt_tag_s1;

  wire [WGT_Q_W-1:0] wgt_start_q = wgt_chunk_start[WGT_IDX_W-1:2];
  wire [5:0] wgt_words_m1 = wgt_chunk_words - 6'd1;

  // Chunk issue and read requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_busy_s1 <= 1'b0;
      wgt_fc_s1 <= 1'b0;
      wgt_slot_s1 <= 1'b0;
      wgt_release_s1 <= 1'b0;
      wgt_tag_s1 <= {NPU_TAG_W{1'b0}};
      wgt_entry_s1 <= {WGT_ENT_W{1'b0}};
      wgt_lo_s1 <= 2'd0;
      wgt_words_s1 <= 6'd0;
      wgt_win_s1 <= 4'd0;
      wgt_win_last_s1 <= 4'd0;
      wgt_last_bank_s1 <= 2'd0;
      wgt_off_s1 <= 6'd0;
      wgt_q_s1 <= {WGT_Q_W{1'b0}};
      wgt_q1_s1 <= {WGT_Q_W{1'b0}};
      opf_wgt_rd_en <= {SPAD_WGT_BANKS{1'b0}};
      opf_wgt_rd_addr <= {(SPAD_WGT_BANKS * SPAD_WGT_AW) {1'b0}};
      wgt_valid_s2 <= 1'b0;
      wgt_entry_s2 <= {WGT_ENT_W{1'b0}};
      wgt_base_s2 <= 6'd0;
      wgt_lo_s2 <= 2'd0;
      wgt_mask_s2 <= {SPAD_WGT_BANKS{1'b0}};
      wgt_last_s2 <= 1'b0;
      wgt_rel_s2 <= {SPAD_WGT_SLOTS{1'b0}};
      for (s = 0; s < SPAD_WGT_SLOTS; s = s + 1) wgt_hold[s] <= 3'd0;
    end else if (cmd_clear) begin
      wgt_busy_s1   <= 1'b0;
      opf_wgt_rd_en <= {SPAD_WGT_BANKS{1'b0}};
      wgt_valid_s2  <= 1'b0;
      for (s = 0; s < SPAD_WGT_SLOTS; s = s + 1) wgt_hold[s] <= 3'd0;
    end else begin
      if (wgt_load) begin
        wgt_busy_s1 <= 1'b1;
        wgt_fc_s1 <= wgt_chunk_fc;
        wgt_slot_s1 <= wgt_chunk_slot;
        wgt_release_s1 <= wgt_chunk_release;
        wgt_tag_s1 <= wgt_chunk_tag;
        wgt_entry_s1 <= wgt_wr_ptr;
        wgt_lo_s1 <= wgt_chunk_start[1:0];
        wgt_words_s1 <= wgt_chunk_words;
        wgt_win_s1 <= 4'd0;
        wgt_win_last_s1 <= wgt_words_m1[5:2];
        wgt_last_bank_s1 <= wgt_chunk_start[1:0] + wgt_words_m1[1:0];
        wgt_off_s1 <= wgt_chunk_params ? 6'd0 : WGT_PARAM_WORDS[5:0];
        wgt_q_s1 <= wgt_start_q;
        wgt_q1_s1 <= wgt_start_q + 1'b1;
      end else if (wgt_fire) begin
        if (wgt_win_last) begin
          wgt_busy_s1 <= 1'b0;
        end else begin
          wgt_win_s1 <= wgt_win_s1 + 4'd1;
          wgt_q_s1   <= wgt_q1_s1;
          wgt_q1_s1  <= wgt_q1_s1 + 1'b1;
        end
      end

      opf_wgt_rd_en <= wgt_fire ? wgt_act : {SPAD_WGT_BANKS{1'b0}};
      if (wgt_fire) opf_wgt_rd_addr <= wgt_addr_new;

      wgt_valid_s2 <= wgt_fire;
      if (wgt_fire) begin
        wgt_entry_s2 <= wgt_entry_s1;
        wgt_base_s2 <= {wgt_win_s1, 2'b00} + wgt_off_s1;
        wgt_lo_s2 <= wgt_lo_s1;
        wgt_mask_s2 <= wgt_act;
        wgt_last_s2 <= wgt_win_last;
        wgt_rel_s2 <= wgt_rel_new;
      end

      for (s = 0; s < SPAD_WGT_SLOTS; s = s + 1) begin
        if (wgt_fire && wgt_rel_new[s]) wgt_hold[s] <= WGT_HOLD_CYCLES;
        else if (wgt_hold[s] != 3'd0) wgt_hold[s] <= wgt_hold[s] - 3'd1;
      end
    end
  end

  // Carry the request tags to the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_valid_s3 <= 1'b0;
      wgt_entry_s3 <= {WGT_ENT_W{1'b0}};
      wgt_base_s3 <= 6'd0;
      wgt_lo_s3 <= 2'd0;
      wgt_mask_s3 <= {SPAD_WGT_BANKS{1'b0}};
      wgt_last_s3 <= 1'b0;
      wgt_rel_s3 <= {SPAD_WGT_SLOTS{1'b0}};
      wgt_valid_s4 <= 1'b0;
      wgt_entry_s4 <= {WGT_ENT_W{1'b0}};
      wgt_base_s4 <= 6'd0;
      wgt_lo_s4 <= 2'd0;
      wgt_mask_s4 <= {SPAD_WGT_BANKS{1'b0}};
      wgt_last_s4 <= 1'b0;
      wgt_rel_s4 <= {SPAD_WGT_SLOTS{1'b0}};
      opf_wgt_release <= {SPAD_WGT_SLOTS{1'b0}};
    end else if (cmd_clear) begin
      wgt_valid_s3 <= 1'b0;
      wgt_valid_s4 <= 1'b0;
      opf_wgt_release <= {SPAD_WGT_SLOTS{1'b0}};
    end else begin
      wgt_valid_s3 <= wgt_valid_s2;
      wgt_entry_s3 <= wgt_entry_s2;
      wgt_base_s3 <= wgt_base_s2;
      wgt_lo_s3 <= wgt_lo_s2;
      wgt_mask_s3 <= wgt_mask_s2;
      wgt_last_s3 <= wgt_last_s2;
      wgt_rel_s3 <= wgt_rel_s2;
      wgt_valid_s4 <= wgt_valid_s3;
      wgt_entry_s4 <= wgt_entry_s3;
      wgt_base_s4 <= wgt_base_s3;
      wgt_lo_s4 <= wgt_lo_s3;
      wgt_mask_s4 <= wgt_mask_s3;
      wgt_last_s4 <= wgt_last_s3;
      wgt_rel_s4 <= wgt_rel_s3;
      opf_wgt_release <= wgt_valid_s4 ? wgt_rel_s4 : {SPAD_WGT_SLOTS{1'b0}};
    end
  end

  // Store read words at their chunk offset. A window starts on a multiple of four words,
  // so word w takes bank (w + lo) mod 4 once the banks are rotated by lo.
  wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] wgt_ret_by1 = wgt_lo_s4[0] ?
      {spad_wgt_rd_data[0+:SPAD_WORD_W], spad_wgt_rd_data[SPAD_WORD_W+:3*SPAD_WORD_W]} :
      spad_wgt_rd_data;
  wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] wgt_ret_data = wgt_lo_s4[1] ?
      {wgt_ret_by1[0+:2*SPAD_WORD_W], wgt_ret_by1[2*SPAD_WORD_W+:2*SPAD_WORD_W]} :
      wgt_ret_by1;
  wire [SPAD_WGT_BANKS-1:0] wgt_ret_by1_mask = wgt_lo_s4[0] ?
      {wgt_mask_s4[0], wgt_mask_s4[SPAD_WGT_BANKS-1:1]} : wgt_mask_s4;
  wire [SPAD_WGT_BANKS-1:0] wgt_ret_mask = wgt_lo_s4[1] ?
      {wgt_ret_by1_mask[1:0], wgt_ret_by1_mask[SPAD_WGT_BANKS-1:2]} : wgt_ret_by1_mask;

  genvar n;
  generate
    for (n = 0; n < DEPTH * WGT_BUF_WORDS; n = n + 1) begin : gen_word
      localparam integer ENTRY = n / WGT_BUF_WORDS;
      localparam integer WORD = n % WGT_BUF_WORDS;
      localparam [WGT_ENT_W-1:0] WORD_ENTRY = ENTRY[WGT_ENT_W-1:0];
      localparam integer WORD_BASE_I = WORD - WORD % SPAD_WGT_BANKS;
      localparam [5:0] WORD_BASE = WORD_BASE_I[5:0];
      localparam integer LANE = WORD % SPAD_WGT_BANKS;
      always @(posedge clk) begin
        if (wgt_valid_s4 && (wgt_entry_s4 == WORD_ENTRY) && (wgt_base_s4 == WORD_BASE) &&
            wgt_ret_mask[LANE]) begin
          wgt_buf_data[n*SPAD_WORD_W+:SPAD_WORD_W] <= wgt_ret_data[LANE*SPAD_WORD_W+:SPAD_WORD_W];
        end
      end
    end
  endgenerate

  // Track entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_wr_ptr <= {WGT_ENT_W{1'b0}};
      wgt_rd_ptr <= {WGT_ENT_W{1'b0}};
      wgt_count <= {(WGT_ENT_W + 1) {1'b0}};
      wgt_buf_done <= {DEPTH{1'b0}};
    end else if (cmd_clear) begin
      wgt_wr_ptr <= {WGT_ENT_W{1'b0}};
      wgt_rd_ptr <= {WGT_ENT_W{1'b0}};
      wgt_count <= {(WGT_ENT_W + 1) {1'b0}};
      wgt_buf_done <= {DEPTH{1'b0}};
    end else begin
      if (wgt_load) begin
        wgt_wr_ptr <= (wgt_wr_ptr == WGT_LAST_ENTRY) ? {WGT_ENT_W{1'b0}} : wgt_wr_ptr + 1'b1;
        wgt_buf_done[wgt_wr_ptr] <= 1'b0;
      end
      if (wgt_head_pop) begin
        wgt_rd_ptr <= (wgt_rd_ptr == WGT_LAST_ENTRY) ? {WGT_ENT_W{1'b0}} : wgt_rd_ptr + 1'b1;
      end
      if (wgt_load && !wgt_head_pop) wgt_count <= wgt_count + 1'b1;
      else if (!wgt_load && wgt_head_pop) wgt_count <= wgt_count - 1'b1;
      if (wgt_valid_s4 && wgt_last_s4) wgt_buf_done[wgt_entry_s4] <= 1'b1;
    end
  end

  assign wgt_head_valid = (wgt_count != {(WGT_ENT_W + 1) {1'b0}}) && wgt_buf_done[wgt_rd_ptr];
  assign wgt_head_words = wgt_buf_data[wgt_rd_ptr*WGT_BUF_W+:WGT_BUF_W];

endmodule
