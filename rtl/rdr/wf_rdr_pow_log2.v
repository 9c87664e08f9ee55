// Power unit log2

module wf_rdr_pow_log2 (
    clk,
    log2_in,
    log2_out
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = 6;
  localparam integer WIDE_W = RDR_SUM_W + RDR_LOG_FRAC_BITS;

  input wire clk;
  input wire [RDR_SUM_W-1:0] log2_in;
  output reg [RDR_LOG_W-1:0] log2_out;

  integer bit_index;

  reg [EXP_W-1:0] lead_exp;
  reg [RDR_SUM_W-1:0] log2_value_s1;
  reg [EXP_W-1:0] log2_exp_s1;
  reg log2_zero_s1;
  reg [RDR_LOG_FRAC_BITS-1:0] log2_index_s2;
  reg [EXP_W-1:0] log2_exp_s2;
  reg log2_zero_s2;
  wire [RDR_LOG_SCALE_BITS-1:0] log2_frac_s2;
  wire [WIDE_W-1:0] log2_shifted_s1 = {log2_value_s1, {RDR_LOG_FRAC_BITS{1'b0}}} >> log2_exp_s1;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^log2_shifted_s1[WIDE_W-1:RDR_LOG_FRAC_BITS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the leading one
  always @(*) begin
    lead_exp = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < RDR_SUM_W; bit_index = bit_index + 1) begin
      if (log2_in[bit_index]) lead_exp = bit_index[EXP_W-1:0];
    end
  end

  // Register exponent and index
  always @(posedge clk) begin
    log2_value_s1 <= log2_in;
    log2_exp_s1   <= lead_exp;
    log2_zero_s1  <= (log2_in == {RDR_SUM_W{1'b0}});
    log2_index_s2 <= log2_shifted_s1[RDR_LOG_FRAC_BITS-1:0];
    log2_exp_s2   <= log2_exp_s1;
    log2_zero_s2  <= log2_zero_s1;
  end

  // Look up the fraction
  wf_rdr_log2 u_table (
      .log2_index(log2_index_s2),
      .log2_frac (log2_frac_s2)
  );

  // Join exponent and fraction, since 256 e + FRAC never carries
  always @(posedge clk) begin
    if (log2_zero_s2) log2_out <= {RDR_LOG_W{1'b0}};
    else log2_out <= {{(RDR_LOG_W - EXP_W - RDR_LOG_SCALE_BITS) {1'b0}}, log2_exp_s2, log2_frac_s2};
  end

endmodule
