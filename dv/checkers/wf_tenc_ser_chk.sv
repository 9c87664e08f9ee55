// Term serializer checker

module wf_tenc_ser_chk #(
    parameter integer REPEAT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ser_clear,
    input logic        ser_load,
    input logic        ser_period,
    input logic        ser_tick,
    input logic        ser_stop,
    input logic [15:0] ser_pos,
    input logic [15:0] ser_neg,
    input logic        ser_valid,
    input logic        ser_sign,
    input logic [ 3:0] ser_exp
);

  logic [15:0] chk_digits;
  logic [15:0] chk_signs;
  logic [15:0] chk_issued;

  // Record the step's digits and the terms already given
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_digits <= '0;
      chk_signs  <= '0;
      chk_issued <= '0;
    end else if (ser_load) begin
      chk_digits <= ser_pos | ser_neg;
      chk_signs  <= ser_neg;
      chk_issued <= '0;
    end else if (REPEAT != 0) begin
      if (ser_period) chk_issued <= '0;
      else if (ser_valid) chk_issued[ser_exp] <= 1'b1;
    end else if (ser_period && ser_valid) begin
      chk_issued[ser_exp] <= 1'b1;
    end
  end

  // Terms
  a_digit :
  assert property (@(posedge clk) disable iff (!rst_n || ser_clear)
      ser_valid |-> chk_digits[ser_exp] && ser_sign == chk_signs[ser_exp])
  else $error("term 2^%0d is not a digit of the operand", ser_exp);

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n || ser_clear) ser_valid |-> !chk_issued[ser_exp])
  else $error("term 2^%0d given twice", ser_exp);

  a_hold_sign :
  assert property (@(posedge clk) disable iff (!rst_n) !ser_valid |-> $stable(
      ser_sign
  ) && $stable(
      ser_exp
  ))
  else $error("sign or exponent moved with valid low");

  // Stop and clear
  a_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ser_stop && !ser_load && !ser_period && !ser_tick |=> !ser_valid)
  else $error("term still valid after stop");

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ser_clear |=> !ser_valid)
  else $error("term still valid after clear");

  // A column lane holds its term for the whole period
  if (REPEAT == 0) begin : g_column
    a_column_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ser_load && !ser_period && !ser_stop && !ser_clear |=> $stable(
        ser_valid
    ) && $stable(
        ser_exp
    ))
    else $error("column term changed inside a period");
  end

endmodule

bind wf_tenc_ser wf_tenc_ser_chk #(.REPEAT(REPEAT)) u_wf_tenc_ser_chk (.*);
