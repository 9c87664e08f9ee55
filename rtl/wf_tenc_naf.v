// NAF recoder

module wf_tenc_naf (
    naf_operand,
    naf_pos,
    naf_neg
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [NPU_OPD_W-1:0] naf_operand;
  output wire [NPU_OPD_W-1:0] naf_pos;
  output wire [NPU_OPD_W-1:0] naf_neg;

  wire [NPU_OPD_W-1:0] naf_half;
  wire [NPU_OPD_W-1:0] naf_sum;
  wire [NPU_OPD_W-1:0] naf_diff;

  // Form floor(3x / 2) as x + (x >>> 1) and drop the carry out, which no digit needs
  assign naf_half = {naf_operand[NPU_OPD_W-1], naf_operand[NPU_OPD_W-1:1]};
  assign naf_sum  = naf_operand + naf_half;

  // Keep digits where 3x and x differ
  assign naf_diff = naf_sum ^ naf_half;
  assign naf_pos  = naf_diff & naf_sum;
  assign naf_neg  = naf_diff & naf_half;

endmodule
