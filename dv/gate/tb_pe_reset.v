// Gate-level reset test of the PE

`timescale 1ns / 1ps

module tb_pe_reset;

  localparam integer LANES = 16;
  localparam integer EXP_W = 4;
  localparam integer DRAIN_W = 64;
  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg cmd_clear;
  reg [LANES-1:0] tenc_col_valid;
  reg [LANES-1:0] tenc_col_sign;
  reg [LANES*EXP_W-1:0] tenc_col_exp;
  reg [LANES-1:0] tenc_row_valid;
  reg [LANES-1:0] tenc_row_sign;
  reg [LANES*EXP_W-1:0] tenc_row_exp;
  reg tenc_cyc_valid;
  reg arr_pe_mask;
  reg arr_flush_s2;
  reg arr_acc_s4;
  reg arr_last_s4;
  reg arr_pe_mask_s4;
  wire pe_clk_en;
  wire [DRAIN_W-1:0] pe_drain_next;

  integer cycle;
  integer errors;
  integer bit_index;
  integer unknown_bits;

  wf_pe dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_clear     (cmd_clear),
      .tenc_col_valid(tenc_col_valid),
      .tenc_col_sign (tenc_col_sign),
      .tenc_col_exp  (tenc_col_exp),
      .tenc_row_valid(tenc_row_valid),
      .tenc_row_sign (tenc_row_sign),
      .tenc_row_exp  (tenc_row_exp),
      .tenc_cyc_valid(tenc_cyc_valid),
      .arr_pe_mask   (arr_pe_mask),
      .arr_flush_s2  (arr_flush_s2),
      .arr_acc_s4    (arr_acc_s4),
      .arr_last_s4   (arr_last_s4),
      .arr_pe_mask_s4(arr_pe_mask_s4),
      .pe_clk_en     (pe_clk_en),
      .pe_drain_next (pe_drain_next)
  );

  // Run the 80 MHz clock once reset is released
  initial begin
    clk = 1'b0;
    clk_run = 1'b0;
  end
  always #6.25 clk = clk_run & ~clk;

  initial begin
    errors = 0;

    // Hold reset with the controls idle and every operand unknown
    rst_n = 1'b0;
    cmd_clear = 1'b0;
    tenc_col_valid = {LANES{1'b0}};
    tenc_row_valid = {LANES{1'b0}};
    tenc_cyc_valid = 1'b0;
    arr_pe_mask = 1'b0;
    arr_flush_s2 = 1'b0;
    arr_acc_s4 = 1'b0;
    arr_last_s4 = 1'b0;
    arr_pe_mask_s4 = 1'b0;
    tenc_col_sign = {LANES{1'bx}};
    tenc_row_sign = {LANES{1'bx}};
    tenc_col_exp = {LANES * EXP_W{1'bx}};
    tenc_row_exp = {LANES * EXP_W{1'bx}};
    // Keep the clock stopped so that only the reset clears the state
    $display("gate reset: holding reset for %0.1f ns from unknown state", RESET_TIME);
    #(RESET_TIME);
    if (pe_clk_en !== 1'b0) begin
      $display("gate reset: pe_clk_en is %b in reset, expected 0", pe_clk_en);
      errors = errors + 1;
    end

    // Release reset, then start the clock
    rst_n = 1'b1;
    #1.0;
    clk_run = 1'b1;
    $display("gate reset: reset released");

    // Check the clock request on every idle cycle
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (pe_clk_en !== 1'b0) begin
        $display("gate reset: cycle %0d pe_clk_en is %b, expected 0", cycle, pe_clk_en);
        errors = errors + 1;
      end
    end

    // Count unknown accumulator bits, which reset to zero
    unknown_bits = 0;
    for (bit_index = 0; bit_index < DRAIN_W; bit_index = bit_index + 1) begin
      if (pe_drain_next[bit_index] !== 1'b0 && pe_drain_next[bit_index] !== 1'b1) begin
        unknown_bits = unknown_bits + 1;
      end
    end
    $display("gate reset: pe_drain_next %h, %0d unknown bits", pe_drain_next, unknown_bits);
    if (pe_drain_next !== {DRAIN_W{1'b0}}) begin
      $display("gate reset: pe_drain_next is not the cleared accumulators");
      errors = errors + 1;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
