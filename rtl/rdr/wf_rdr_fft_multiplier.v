// FFT twiddle multiplier

module wf_rdr_fft_multiplier (
    clk,
    rst_n,
    clear,
    advance,
    pair_mode,
    in_valid,
    in_re,
    in_im,
    out_valid,
    out_re,
    out_im,
    sat_count
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STAGE is the odd butterfly stage in front, which closes the pair STAGE - 1, STAGE
  parameter integer STAGE = 1;

  localparam integer PAIR_LOG2 = RDR_FFT_STAGES - STAGE;
  localparam integer COUNT_W = PAIR_LOG2 + 1;
  localparam integer QUARTER_W = PAIR_LOG2 - 1;
  localparam integer STEP_LOG2 = STAGE - 1;
  localparam integer PRODUCT_W = 2 * RDR_PART_W;
  localparam integer ACC_W = PRODUCT_W + 2;
  localparam integer SAT_W = 2;
  localparam integer ROUND_SHIFT = 15;
  localparam signed [ACC_W-1:0] ROUND = 1 <<< (ROUND_SHIFT - 1);
  localparam signed [ACC_W-ROUND_SHIFT-1:0] PART_MAX = 32767;
  localparam signed [ACC_W-ROUND_SHIFT-1:0] PART_MIN = -32768;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire advance;
  input wire pair_mode;
  input wire in_valid;
  input wire [RDR_PART_W-1:0] in_re;
  input wire [RDR_PART_W-1:0] in_im;
  output reg out_valid;
  output reg [RDR_PART_W-1:0] out_re;
  output reg [RDR_PART_W-1:0] out_im;
  output reg [SAT_W-1:0] sat_count;

  // Round the top part of a sum and saturate it
  function automatic [RDR_PART_W:0] round_part(input signed [ACC_W-ROUND_SHIFT-1:0] shifted);
    begin
      if (shifted > PART_MAX) round_part = {1'b1, PART_MAX[RDR_PART_W-1:0]};
      else if (shifted < PART_MIN) round_part = {1'b1, PART_MIN[RDR_PART_W-1:0]};
      else round_part = {1'b0, shifted[RDR_PART_W-1:0]};
    end
  endfunction

  reg [COUNT_W-1:0] mult_count;

  reg mult_valid_s1;
  reg mult_skip_s1;
  reg [RDR_PART_W-1:0] mult_re_s1;
  reg [RDR_PART_W-1:0] mult_im_s1;
  reg [RDR_TWIDDLE_W-1:0] mult_w_re_s1;
  reg [RDR_TWIDDLE_W-1:0] mult_w_im_s1;

  reg mult_valid_s2;
  reg mult_skip_s2;
  reg [RDR_PART_W-1:0] mult_re_s2;
  reg [RDR_PART_W-1:0] mult_im_s2;
  reg signed [PRODUCT_W-1:0] mult_rr_s2;
  reg signed [PRODUCT_W-1:0] mult_ii_s2;
  reg signed [PRODUCT_W-1:0] mult_ri_s2;
  reg signed [PRODUCT_W-1:0] mult_ir_s2;

  // Form the twiddle index (h + 2q) i2 from the position in the block
  wire mult_h = pair_mode && mult_count[PAIR_LOG2];
  wire mult_q = mult_count[PAIR_LOG2-1];
  wire [RDR_BIN_W-1:0] mult_i2 = {{(RDR_BIN_W - QUARTER_W) {1'b0}}, mult_count[QUARTER_W-1:0]};
  wire [RDR_BIN_W-1:0] mult_factor = (mult_h ? mult_i2 : {RDR_BIN_W{1'b0}}) +
      (mult_q ? (mult_i2 << 1) : {RDR_BIN_W{1'b0}});
  wire [RDR_BIN_W-1:0] mult_index = mult_factor << STEP_LOG2;

  wire [RDR_TWIDDLE_W-1:0] mult_w_re;
  wire [RDR_TWIDDLE_W-1:0] mult_w_im;

  wf_rdr_twiddle u_twiddle (
      .twiddle_index(mult_index),
      .twiddle_re   (mult_w_re),
      .twiddle_im   (mult_w_im)
  );

  // Count the positions of arriving samples
  // A radix-2 transform spans half the count, so the top bit is held at 0 there. An odd number
  // of transforms would otherwise leave an offset for the next pass.
  wire [COUNT_W-1:0] mult_count_step = mult_count + 1'b1;
  wire [COUNT_W-1:0] mult_count_next = {
    pair_mode && mult_count_step[PAIR_LOG2], mult_count_step[PAIR_LOG2-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_count <= {COUNT_W{1'b0}};
    end else if (clear) begin
      mult_count <= {COUNT_W{1'b0}};
    end else if (advance && in_valid) begin
      mult_count <= mult_count_next;
    end
  end

  // Valid flags of the three steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_valid_s1 <= 1'b0;
      mult_valid_s2 <= 1'b0;
      out_valid <= 1'b0;
    end else if (clear) begin
      mult_valid_s1 <= 1'b0;
      mult_valid_s2 <= 1'b0;
      out_valid <= 1'b0;
    end else if (advance) begin
      mult_valid_s1 <= in_valid;
      mult_valid_s2 <= mult_valid_s1;
      out_valid <= mult_valid_s2;
    end
  end

  // Look up the twiddle
  always @(posedge clk) begin
    if (advance) begin
      mult_skip_s1 <= (mult_index == {RDR_BIN_W{1'b0}});
      mult_re_s1   <= in_re;
      mult_im_s1   <= in_im;
      mult_w_re_s1 <= mult_w_re;
      mult_w_im_s1 <= mult_w_im;
    end
  end

  // Multiply
  always @(posedge clk) begin
    if (advance) begin
      mult_skip_s2 <= mult_skip_s1;
      mult_re_s2   <= mult_re_s1;
      mult_im_s2   <= mult_im_s1;
      mult_rr_s2   <= $signed(mult_re_s1) * $signed(mult_w_re_s1);
      mult_ii_s2   <= $signed(mult_im_s1) * $signed(mult_w_im_s1);
      mult_ri_s2   <= $signed(mult_re_s1) * $signed(mult_w_im_s1);
      mult_ir_s2   <= $signed(mult_im_s1) * $signed(mult_w_re_s1);
    end
  end

  // Sum, round and saturate
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] mult_sum_re = {{2{mult_rr_s2[PRODUCT_W-1]}}, mult_rr_s2} -
      {{2{mult_ii_s2[PRODUCT_W-1]}}, mult_ii_s2} + ROUND;
  wire signed [ACC_W-1:0] mult_sum_im = {{2{mult_ri_s2[PRODUCT_W-1]}}, mult_ri_s2} +
      {{2{mult_ir_s2[PRODUCT_W-1]}}, mult_ir_s2} + ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDR_PART_W:0] mult_out_re = round_part(mult_sum_re[ACC_W-1:ROUND_SHIFT]);
  wire [RDR_PART_W:0] mult_out_im = round_part(mult_sum_im[ACC_W-1:ROUND_SHIFT]);

  always @(posedge clk) begin
    if (advance) begin
      out_re <= mult_skip_s2 ? mult_re_s2 : mult_out_re[RDR_PART_W-1:0];
      out_im <= mult_skip_s2 ? mult_im_s2 : mult_out_im[RDR_PART_W-1:0];
    end
  end

  // Report saturations once per advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count <= {SAT_W{1'b0}};
    end else if (clear) begin
      sat_count <= {SAT_W{1'b0}};
    end else if (advance && mult_valid_s2 && !mult_skip_s2) begin
      sat_count <= {1'b0, mult_out_re[RDR_PART_W]} + {1'b0, mult_out_im[RDR_PART_W]};
    end else begin
      sat_count <= {SAT_W{1'b0}};
    end
  end

endmodule
