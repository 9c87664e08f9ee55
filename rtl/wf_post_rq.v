// Post-processor requantization lane

module wf_post_rq (
    input  wire        clk,
    input  wire [31:0] rq_acc,
    input  wire [31:0] rq_bias,
    input  wire [31:0] rq_scale,
    output wire [15:0] rq_value
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = NPU_ACC_W;
  localparam integer LZ_W = 5;
  localparam integer FP_FRAC_W = 23;
  localparam integer FP_EXP_W = 8;
  localparam integer SIG_W = FP_FRAC_W + 1;
  localparam integer PROD_W = 2 * SIG_W;
  localparam integer PART_W = SIG_W / 3;
  localparam integer PART_PROD_W = SIG_W + PART_W;
  localparam integer EXP_W = 10;
  localparam integer OUT_W = 16;
  localparam integer FP_SIGN_BIT = 31;

  // The converted sum is sig x 2^(8 - lz) and the scale is sig x 2^(exp - 150).
  localparam signed [EXP_W-1:0] EXP_OFFSET = -10'sd142;
  localparam signed [EXP_W-1:0] PROD_OFFSET = 10'sd23;
  localparam [SIG_W-1:0] SIG_ONE = 24'h800000;
  localparam [SIG_W-1:0] POS_LIMIT = 24'd32767;
  localparam [SIG_W-1:0] NEG_LIMIT = 24'd32768;

  // Capture lane inputs
  reg [ACC_W-1:0] rq_acc_s1;
  reg [ACC_W-1:0] rq_bias_s1;
  reg [31:0] rq_scale_s1;

  always @(posedge clk) begin
    rq_acc_s1   <= rq_acc;
    rq_bias_s1  <= rq_bias;
    rq_scale_s1 <= rq_scale;
  end

  // Add bias modulo 2^32
  reg [ACC_W-1:0] rq_sum_s2;
  reg [31:0] rq_scale_s2;

  always @(posedge clk) begin
    rq_sum_s2   <= rq_acc_s1 + rq_bias_s1;
    rq_scale_s2 <= rq_scale_s1;
  end

  // Take the magnitude
  reg rq_sign_s3;
  reg [ACC_W-1:0] rq_mag_s3;
  reg [31:0] rq_scale_s3;

  always @(posedge clk) begin
    rq_sign_s3  <= rq_sum_s2[ACC_W-1];
    rq_mag_s3   <= rq_sum_s2[ACC_W-1] ? (~rq_sum_s2 + 1'b1) : rq_sum_s2;
    rq_scale_s3 <= rq_scale_s2;
  end

  // Count leading zeros and normalize in one pass
  reg [ACC_W-1:0] lz_step16;
  reg [ACC_W-1:0] lz_step8;
  reg [ACC_W-1:0] lz_step4;
  reg [ACC_W-1:0] lz_step2;
  reg [ACC_W-1:0] lz_step1;
  reg [ LZ_W-1:0] lz_count;

  always @(*) begin
    lz_count[4] = ~|rq_mag_s3[31:16];
    lz_step16   = lz_count[4] ? {rq_mag_s3[15:0], 16'd0} : rq_mag_s3;
    lz_count[3] = ~|lz_step16[31:24];
    lz_step8    = lz_count[3] ? {lz_step16[23:0], 8'd0} : lz_step16;
    lz_count[2] = ~|lz_step8[31:28];
    lz_step4    = lz_count[2] ? {lz_step8[27:0], 4'd0} : lz_step8;
    lz_count[1] = ~|lz_step4[31:30];
    lz_step2    = lz_count[1] ? {lz_step4[29:0], 2'd0} : lz_step4;
    lz_count[0] = ~lz_step2[31];
    lz_step1    = lz_count[0] ? {lz_step2[30:0], 1'b0} : lz_step2;
  end

  reg rq_sign_s4;
  reg [ACC_W-1:0] rq_norm_s4;
  reg [LZ_W-1:0] rq_lz_s4;
  reg [31:0] rq_scale_s4;

  always @(posedge clk) begin
    rq_sign_s4  <= rq_sign_s3;
    rq_norm_s4  <= lz_step1;
    rq_lz_s4    <= lz_count;
    rq_scale_s4 <= rq_scale_s3;
  end

  // Round the sum to FP32
  wire to_float_up = rq_norm_s4[7] & ((|rq_norm_s4[6:0]) | rq_norm_s4[8]);
  wire [SIG_W:0] to_float_sum = {1'b0, rq_norm_s4[31:8]} + {{SIG_W{1'b0}}, to_float_up};
  wire to_float_carry = to_float_sum[SIG_W];
  wire [FP_EXP_W-1:0] scale_exp = rq_scale_s4[FP_SIGN_BIT-1:FP_FRAC_W];

  reg rq_sign_s5;
  reg rq_zero_s5;
  reg [SIG_W-1:0] rq_sig_s5;
  reg signed [EXP_W-1:0] rq_exp_s5;
  reg [SIG_W-1:0] rq_scale_sig_s5;

  always @(posedge clk) begin
    rq_sign_s5 <= rq_sign_s4 ^ rq_scale_s4[FP_SIGN_BIT];
    rq_zero_s5 <= ~rq_norm_s4[ACC_W-1] | (scale_exp == {FP_EXP_W{1'b0}});
    rq_sig_s5 <= to_float_carry ? SIG_ONE : to_float_sum[SIG_W-1:0];
    rq_exp_s5 <= $signed(
        {2'b00, scale_exp}
    ) + EXP_OFFSET - $signed(
        {{(EXP_W - LZ_W) {1'b0}}, rq_lz_s4}
    ) + $signed(
        {{(EXP_W - 1) {1'b0}}, to_float_carry}
    );
    rq_scale_sig_s5 <= {1'b1, rq_scale_s4[FP_FRAC_W-1:0]};
  end

  // Form the partial products
  // Three 24 by 8 products keep this stage short at the slow corner.
  reg rq_sign_s6;
  reg rq_zero_s6;
  reg signed [EXP_W-1:0] rq_exp_s6;
  reg [PART_PROD_W-1:0] rq_part0_s6;
  reg [PART_PROD_W-1:0] rq_part1_s6;
  reg [PART_PROD_W-1:0] rq_part2_s6;

  always @(posedge clk) begin
    rq_sign_s6  <= rq_sign_s5;
    rq_zero_s6  <= rq_zero_s5;
    rq_exp_s6   <= rq_exp_s5;
    rq_part0_s6 <= rq_sig_s5 * rq_scale_sig_s5[0+:PART_W];
    rq_part1_s6 <= rq_sig_s5 * rq_scale_sig_s5[PART_W+:PART_W];
    rq_part2_s6 <= rq_sig_s5 * rq_scale_sig_s5[2*PART_W+:PART_W];
  end

  // Sum the partial products
  reg rq_sign_s7;
  reg rq_zero_s7;
  reg signed [EXP_W-1:0] rq_exp_s7;
  reg [PROD_W-1:0] rq_prod_s7;

  always @(posedge clk) begin
    rq_sign_s7 <= rq_sign_s6;
    rq_zero_s7 <= rq_zero_s6;
    rq_exp_s7 <= rq_exp_s6;
    rq_prod_s7 <= {rq_part2_s6, {(2 * PART_W) {1'b0}}} + {{PART_W{1'b0}}, rq_part1_s6, {PART_W{1'b0}}}
        + {{(2 * PART_W) {1'b0}}, rq_part0_s6};
  end

  // Round the product to FP32
  wire prod_high = rq_prod_s7[PROD_W-1];
  wire [SIG_W-1:0] prod_sig = prod_high ? rq_prod_s7[47:24] : rq_prod_s7[46:23];
  wire prod_guard = prod_high ? rq_prod_s7[23] : rq_prod_s7[22];
  wire prod_sticky = prod_high ? (|rq_prod_s7[22:0]) : (|rq_prod_s7[21:0]);
  wire prod_up = prod_guard & (prod_sticky | prod_sig[0]);
  wire [SIG_W:0] prod_round = {1'b0, prod_sig} + {{SIG_W{1'b0}}, prod_up};

  reg rq_sign_s8;
  reg rq_zero_s8;
  reg [SIG_W-1:0] rq_sig_s8;
  reg signed [EXP_W-1:0] rq_exp_s8;

  always @(posedge clk) begin
    rq_sign_s8 <= rq_sign_s7;
    rq_zero_s8 <= rq_zero_s7;
    rq_sig_s8 <= prod_round[SIG_W] ? SIG_ONE : prod_round[SIG_W-1:0];
    rq_exp_s8 <= rq_exp_s7 + PROD_OFFSET + $signed(
        {{(EXP_W - 1) {1'b0}}, prod_high}
    ) + $signed(
        {{(EXP_W - 1) {1'b0}}, prod_round[SIG_W]}
    );
  end

  // Shift the product to its integer part
  // An exponent of 0 or more is at least 2^23 and saturates. Below -24 the
  // magnitude is under one half and rounds to zero.
  wire int_big = ~rq_exp_s8[EXP_W-1];
  wire signed [EXP_W-1:0] int_shift = -rq_exp_s8;
  wire int_tiny = (int_shift > $signed(SIG_W[EXP_W-1:0]));
  wire [PROD_W-1:0] int_shifted = {rq_sig_s8, {SIG_W{1'b0}}} >> int_shift[LZ_W-1:0];

  reg rq_sign_s9;
  reg rq_big_s9;
  reg [SIG_W-1:0] rq_int_s9;
  reg rq_guard_s9;
  reg rq_sticky_s9;

  always @(posedge clk) begin
    rq_sign_s9 <= rq_sign_s8;
    rq_big_s9  <= int_big & ~rq_zero_s8;
    if (rq_zero_s8 | int_big | int_tiny) begin
      rq_int_s9    <= {SIG_W{1'b0}};
      rq_guard_s9  <= 1'b0;
      rq_sticky_s9 <= 1'b0;
    end else begin
      rq_int_s9    <= int_shifted[PROD_W-1:SIG_W];
      rq_guard_s9  <= int_shifted[SIG_W-1];
      rq_sticky_s9 <= |int_shifted[SIG_W-2:0];
    end
  end

  // Round to an integer, ties to even
  wire int_up = rq_guard_s9 & (rq_sticky_s9 | rq_int_s9[0]);

  reg rq_sign_s10;
  reg rq_big_s10;
  reg [SIG_W-1:0] rq_int_s10;

  always @(posedge clk) begin
    rq_sign_s10 <= rq_sign_s9;
    rq_big_s10  <= rq_big_s9;
    rq_int_s10  <= rq_int_s9 + {{(SIG_W - 1) {1'b0}}, int_up};
  end

  // Saturate to INT16 and apply the sign
  wire sat_pos = ~rq_sign_s10 & (rq_big_s10 | (rq_int_s10 > POS_LIMIT));
  wire sat_neg = rq_sign_s10 & (rq_big_s10 | (rq_int_s10 > NEG_LIMIT));
  wire [OUT_W-1:0] int_low = rq_int_s10[OUT_W-1:0];

  reg [OUT_W-1:0] rq_value_s11;

  always @(posedge clk) begin
    if (sat_pos) rq_value_s11 <= 16'h7fff;
    else if (sat_neg) rq_value_s11 <= 16'h8000;
    else if (rq_sign_s10) rq_value_s11 <= ~int_low + 1'b1;
    else rq_value_s11 <= int_low;
  end

  assign rq_value = rq_value_s11;

endmodule
