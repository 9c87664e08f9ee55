// Term serializer lane

module wf_tenc_ser (
    clk,
    rst_n,
    ser_clear,
    ser_load,
    ser_period,
    ser_tick,
    ser_stop,
    ser_pos,
    ser_neg,
    ser_valid,
    ser_sign,
    ser_exp
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A row lane repeats its terms in every period, a column lane walks through them once
  parameter integer REPEAT = 0;

  input wire clk;
  input wire rst_n;
  input wire ser_clear;
  input wire ser_load;
  input wire ser_period;
  input wire ser_tick;
  input wire ser_stop;
  input wire [NPU_OPD_W-1:0] ser_pos;
  input wire [NPU_OPD_W-1:0] ser_neg;
  output reg ser_valid;
  output reg ser_sign;
  output reg [NPU_EXP_W-1:0] ser_exp;

  reg     [NPU_OPD_W-1:0] ser_digits;
  reg     [NPU_OPD_W-1:0] ser_signs;
  reg     [NPU_OPD_W-1:0] ser_above;
  reg     [NPU_OPD_W-1:0] ser_source;
  reg     [NPU_EXP_W-1:0] ser_low_exp;
  reg                     ser_next;
  wire    [NPU_OPD_W-1:0] ser_source_neg;
  wire                    ser_has_term;
  wire                    ser_emit;
  integer                 bit_index;

  // Keep the digit set for the whole step
  always @(posedge clk) begin
    if (ser_load) begin
      ser_digits <= ser_pos | ser_neg;
      ser_signs  <= ser_neg;
    end
  end

  // Mask the digits above the term on the bus, which are the ones not yet issued
  always @(*) begin
    for (bit_index = 0; bit_index < NPU_OPD_W; bit_index = bit_index + 1)
    ser_above[bit_index] = (bit_index > ser_exp);
  end

  // Pick the digits to draw the next term from
  always @(*) begin
    ser_next   = 1'b0;
    ser_source = ser_digits & ser_above;
    if (ser_load) begin
      ser_next   = 1'b1;
      ser_source = ser_pos | ser_neg;
    end else if (ser_period) begin
      ser_next = 1'b1;
      if (REPEAT != 0) ser_source = ser_digits;
    end else if (ser_tick && REPEAT != 0) begin
      ser_next = 1'b1;
    end
  end

  assign ser_source_neg = ser_load ? ser_neg : ser_signs;
  assign ser_has_term = |ser_source;

  // Encode the lowest remaining digit, scanning from the top so the lowest one wins
  always @(*) begin
    ser_low_exp = {NPU_EXP_W{1'b0}};
    for (bit_index = NPU_OPD_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (ser_source[bit_index]) ser_low_exp = bit_index[NPU_EXP_W-1:0];
    end
  end

  // Present a term or hold sign and exponent with valid low
  assign ser_emit = ser_next && ser_has_term && !ser_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_valid <= 1'b0;
    end else if (ser_clear) begin
      ser_valid <= 1'b0;
    end else if (ser_next) begin
      ser_valid <= ser_has_term;
    end else if (ser_stop) begin
      ser_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_sign <= 1'b0;
      ser_exp  <= {NPU_EXP_W{1'b0}};
    end else if (ser_emit) begin
      ser_sign <= ser_source_neg[ser_low_exp];
      ser_exp  <= ser_low_exp;
    end
  end

endmodule
