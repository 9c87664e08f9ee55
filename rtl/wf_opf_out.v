// Operand fetch set and pass record output

module wf_opf_out (
    clk,
    rst_n,
    cmd_clear,
    cmd_flush,
    out_act_valid,
    out_act_pop,
    out_act_words,
    out_first,
    out_last,
    out_acc,
    out_chunk_end,
    out_lmin,
    out_nf,
    out_ncols,
    out_lane_hi,
    out_act16,
    out_wgt16,
    out_dw,
    out_tag,
    out_wgt_valid,
    out_wgt_pop,
    out_wgt_words,
    out_pass_valid,
    out_pass_pop,
    out_pass_info,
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
    post_pass_ready
);

  // Include files carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OUT_COL_WORDS = 4;
  localparam integer OUT_ACT_W = NPU_COLS * OUT_COL_WORDS * SPAD_WORD_W;
  localparam integer OUT_PARAM_WORDS = 8;
  localparam integer OUT_WGT_W = (OUT_PARAM_WORDS + 32) * SPAD_WORD_W;
  localparam integer OUT_BYTE_W = 8;
  localparam integer OUT_HALF_W = 16;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire cmd_flush;
  input wire out_act_valid;
  output wire out_act_pop;
  input wire [OUT_ACT_W-1:0] out_act_words;
  input wire out_first;
  input wire out_last;
  input wire out_acc;
  input wire out_chunk_end;
  input wire [NPU_LEN_W-1:0] out_lmin;
  input wire [3:0] out_nf;
  input wire [3:0] out_ncols;
  input wire out_lane_hi;
  input wire out_act16;
  input wire out_wgt16;
  input wire out_dw;
  input wire [NPU_TAG_W-1:0] out_tag;
  input wire out_wgt_valid;
  output wire out_wgt_pop;
  input wire [OUT_WGT_W-1:0] out_wgt_words;
  input wire out_pass_valid;
  output wire out_pass_pop;
  input wire [PASS_PARAMS_LSB-1:0] out_pass_info;
  output reg opf_set_valid;
  input wire tenc_set_ready;
  output reg [NPU_COL_OPD_W-1:0] opf_set_act;
  output reg [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  output reg opf_set_wgt_reuse;
  output reg [NPU_LEN_W-1:0] opf_set_lmin;
  output reg opf_set_acc;
  output reg opf_set_first;
  output reg opf_set_last;
  output reg [NPU_ROWS-1:0] opf_set_row_mask;
  output reg [NPU_COLS-1:0] opf_set_col_mask;
  output reg [NPU_TAG_W-1:0] opf_set_tag;
  output reg opf_pass_valid;
  output reg [PASS_W-1:0] opf_pass;
  input wire post_pass_ready;

  integer c;
  integer r;
  integer l;

  // Spread activation words on lanes
  reg [NPU_COL_OPD_W-1:0] out_act_lanes;
  reg [SPAD_WORD_W-1:0] out_act_word;
  always @(*) begin
    for (c = 0; c < NPU_COLS; c = c + 1) begin
      for (l = 0; l < NPU_LANES; l = l + 1) begin
        if (out_act16) begin
          out_act_word = out_act_words[(c*OUT_COL_WORDS+l/4)*SPAD_WORD_W+:SPAD_WORD_W];
          out_act_lanes[(c*NPU_LANES+l)*NPU_OPD_W+:NPU_OPD_W] =
              out_act_word[(l%4)*OUT_HALF_W+:OUT_HALF_W];
        end else begin
          out_act_word = out_act_words[(c*OUT_COL_WORDS+l/8)*SPAD_WORD_W+:SPAD_WORD_W];
          out_act_lanes[(c*NPU_LANES+l)*NPU_OPD_W+:NPU_OPD_W] = {
            {(NPU_OPD_W - OUT_BYTE_W) {out_act_word[(l%8)*OUT_BYTE_W+OUT_BYTE_W-1]}},
            out_act_word[(l%8)*OUT_BYTE_W+:OUT_BYTE_W]
          };
        end
      end
    end
  end

  // Spread weight words on lanes
  reg [NPU_ROW_OPD_W-1:0] out_wgt_lanes;
  reg [SPAD_WORD_W-1:0] out_wgt_word;
  reg [NPU_OPD_W-1:0] out_dw_value;
  reg [3:0] out_dw_lane;
  always @(*) begin
    for (r = 0; r < NPU_ROWS; r = r + 1) begin
      if (out_wgt16) begin
        out_wgt_word = out_wgt_words[(OUT_PARAM_WORDS+r/4)*SPAD_WORD_W+:SPAD_WORD_W];
        out_dw_value = out_wgt_word[(r%4)*OUT_HALF_W+:OUT_HALF_W];
      end else begin
        out_wgt_word = out_wgt_words[OUT_PARAM_WORDS*SPAD_WORD_W+:SPAD_WORD_W];
        out_dw_value = {
          {(NPU_OPD_W - OUT_BYTE_W) {out_wgt_word[r*OUT_BYTE_W+OUT_BYTE_W-1]}},
          out_wgt_word[r*OUT_BYTE_W+:OUT_BYTE_W]
        };
      end
      out_dw_lane = {out_lane_hi, r[2:0]};
      for (l = 0; l < NPU_LANES; l = l + 1) begin
        if (r >= out_nf) begin
          out_wgt_lanes[(r*NPU_LANES+l)*NPU_OPD_W+:NPU_OPD_W] = {NPU_OPD_W{1'b0}};
        end else if (out_dw) begin
          out_wgt_lanes[(r*NPU_LANES+l)*NPU_OPD_W+:NPU_OPD_W] =
              (out_dw_lane == l[3:0]) ? out_dw_value : {NPU_OPD_W{1'b0}};
        end else if (out_wgt16) begin
          out_wgt_word = out_wgt_words[(OUT_PARAM_WORDS+r*4+l/4)*SPAD_WORD_W+:SPAD_WORD_W];
          out_wgt_lanes[(r*NPU_LANES+l)*NPU_OPD_W+:NPU_OPD_W] =
              out_wgt_word[(l%4)*OUT_HALF_W+:OUT_HALF_W];
        end else begin
          out_wgt_word = out_wgt_words[(OUT_PARAM_WORDS+r*2+l/8)*SPAD_WORD_W+:SPAD_WORD_W];
          out_wgt_lanes[(r*NPU_LANES+l)*NPU_OPD_W+:NPU_OPD_W] = {
            {(NPU_OPD_W - OUT_BYTE_W) {out_wgt_word[(l%8)*OUT_BYTE_W+OUT_BYTE_W-1]}},
            out_wgt_word[(l%8)*OUT_BYTE_W+:OUT_BYTE_W]
          };
        end
      end
    end
  end

  // Build row and column masks
  reg [NPU_ROWS-1:0] out_row_mask;
  reg [NPU_COLS-1:0] out_col_mask;
  always @(*) begin
    for (r = 0; r < NPU_ROWS; r = r + 1) out_row_mask[r] = (r < out_nf);
    for (c = 0; c < NPU_COLS; c = c + 1) out_col_mask[c] = (c < out_ncols);
  end

  // Load the next set once its pass record has room
  wire out_set_free = !opf_set_valid || tenc_set_ready;
  wire out_pass_free = !opf_pass_valid || post_pass_ready;
  wire out_pass_ok = !out_first || (out_pass_valid && out_pass_free);
  wire out_load = out_act_valid && out_wgt_valid && out_pass_ok && out_set_free && !cmd_flush;

  assign out_act_pop  = out_load;
  assign out_wgt_pop  = out_load && out_chunk_end;
  assign out_pass_pop = out_load && out_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opf_set_valid <= 1'b0;
      opf_set_wgt_reuse <= 1'b0;
      opf_set_lmin <= {NPU_LEN_W{1'b0}};
      opf_set_acc <= 1'b0;
      opf_set_first <= 1'b0;
      opf_set_last <= 1'b0;
      opf_set_row_mask <= {NPU_ROWS{1'b0}};
      opf_set_col_mask <= {NPU_COLS{1'b0}};
      opf_set_tag <= {NPU_TAG_W{1'b0}};
      opf_pass_valid <= 1'b0;
    end else if (cmd_clear) begin
      opf_set_valid  <= 1'b0;
      opf_pass_valid <= 1'b0;
    end else begin
      if (out_load) begin
        opf_set_valid <= 1'b1;
        opf_set_wgt_reuse <= out_acc;
        opf_set_lmin <= out_lmin;
        opf_set_acc <= out_acc;
        opf_set_first <= out_first;
        opf_set_last <= out_last;
        opf_set_row_mask <= out_row_mask;
        opf_set_col_mask <= out_col_mask;
        opf_set_tag <= out_tag;
      end else if (tenc_set_ready) begin
        opf_set_valid <= 1'b0;
      end

      if (out_load && out_first) opf_pass_valid <= 1'b1;
      else if (post_pass_ready) opf_pass_valid <= 1'b0;
    end
  end

  // Capture operand and record payloads
  always @(posedge clk) begin
    if (out_load) begin
      opf_set_act <= out_act_lanes;
      opf_set_wgt <= out_wgt_lanes;
    end
    if (out_load && out_first) begin
      opf_pass <= {out_wgt_words[OUT_PARAM_WORDS*SPAD_WORD_W-1:0], out_pass_info};
    end
  end

endmodule
