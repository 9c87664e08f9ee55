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

  // A NAF never has two adjacent digits, so each pair of bit positions holds at
  // most one. The digit set is kept and searched by pairs.
  localparam integer SER_PAIRS = NPU_OPD_W / 2;
  localparam integer SER_PAIR_W = NPU_EXP_W - 1;

  reg     [ SER_PAIRS-1:0] ser_present;
  reg     [ SER_PAIRS-1:0] ser_upper;
  reg     [ SER_PAIRS-1:0] ser_negative;
  reg     [ SER_PAIRS-1:0] ser_new_present;
  reg     [ SER_PAIRS-1:0] ser_new_upper;
  reg     [ SER_PAIRS-1:0] ser_new_negative;
  reg     [ SER_PAIRS-1:0] ser_above;
  reg     [ SER_PAIRS-1:0] ser_source;
  reg     [SER_PAIR_W-1:0] ser_low_pair;
  reg                      ser_next;
  wire    [ SER_PAIRS-1:0] ser_source_upper;
  wire    [ SER_PAIRS-1:0] ser_source_negative;
  wire                     ser_has_term;
  wire                     ser_emit;
  integer                  pair;

  // Fold the incoming digits into pairs
  always @(*) begin
    for (pair = 0; pair < SER_PAIRS; pair = pair + 1) begin
      ser_new_upper[pair] = ser_pos[pair*2+1] | ser_neg[pair*2+1];
      ser_new_present[pair] = ser_new_upper[pair] | ser_pos[pair*2] | ser_neg[pair*2];
      ser_new_negative[pair] = ser_neg[pair*2] | ser_neg[pair*2+1];
    end
  end

  // Keep the digit set for the whole step
  always @(posedge clk) begin
    if (ser_load) begin
      ser_present  <= ser_new_present;
      ser_upper    <= ser_new_upper;
      ser_negative <= ser_new_negative;
    end
  end

  // Mask the pairs above the term on the bus, which hold the digits not yet issued
  always @(*) begin
    for (pair = 0; pair < SER_PAIRS; pair = pair + 1)
    ser_above[pair] = (pair > ser_exp[NPU_EXP_W-1:1]);
  end

  // Pick the pairs to draw the next term from
  always @(*) begin
    ser_next   = 1'b0;
    ser_source = ser_present & ser_above;
    if (ser_load) begin
      ser_next   = 1'b1;
      ser_source = ser_new_present;
    end else if (ser_period) begin
      ser_next = 1'b1;
      if (REPEAT != 0) ser_source = ser_present;
    end else if (ser_tick && REPEAT != 0) begin
      ser_next = 1'b1;
    end
  end

  assign ser_source_upper = ser_load ? ser_new_upper : ser_upper;
  assign ser_source_negative = ser_load ? ser_new_negative : ser_negative;
  assign ser_has_term = |ser_source;

  // Find the lowest remaining pair, scanning from the top so the lowest one wins
  always @(*) begin
    ser_low_pair = {SER_PAIR_W{1'b0}};
    for (pair = SER_PAIRS - 1; pair >= 0; pair = pair - 1) begin
      if (ser_source[pair]) ser_low_pair = pair[SER_PAIR_W-1:0];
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
      ser_sign <= ser_source_negative[ser_low_pair];
      ser_exp  <= {ser_low_pair, ser_source_upper[ser_low_pair]};
    end
  end

endmodule
