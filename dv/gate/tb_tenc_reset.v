// Gate-level reset test of the term encoder

`timescale 1ns / 1ps

module tb_tenc_reset;

  `include "wf_params.vh"

  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg cmd_clear;
  reg [NPU_LANES-1:0] cmd_clear_lane;
  reg opf_set_valid;
  wire tenc_set_ready;
  reg [NPU_COL_OPD_W-1:0] opf_set_act;
  reg [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  reg opf_set_wgt_reuse;
  reg [NPU_LEN_W-1:0] opf_set_lmin;
  reg opf_set_acc;
  reg opf_set_first;
  reg opf_set_last;
  reg [NPU_ROWS-1:0] opf_set_row_mask;
  reg [NPU_COLS-1:0] opf_set_col_mask;
  reg [NPU_TAG_W-1:0] opf_set_tag;
  wire [NPU_COL_LANES-1:0] tenc_col_valid;
  wire [NPU_COL_LANES-1:0] tenc_col_sign;
  wire [NPU_COL_LANES*NPU_EXP_W-1:0] tenc_col_exp;
  wire [NPU_ROW_LANES-1:0] tenc_row_valid;
  wire [NPU_ROW_LANES-1:0] tenc_row_sign;
  wire [NPU_ROW_LANES*NPU_EXP_W-1:0] tenc_row_exp;
  wire tenc_cyc_valid;
  wire tenc_cyc_acc;
  wire tenc_cyc_flush;
  wire tenc_cyc_last;
  wire [NPU_ROWS-1:0] tenc_row_mask;
  wire [NPU_COLS-1:0] tenc_col_mask;
  reg post_drain_ack;
  wire tenc_stat_step;
  wire tenc_stat_start;
  wire [NPU_PAIRS_W-1:0] tenc_stat_pairs;
  wire [NPU_TAG_W-1:0] tenc_stat_tag;
  wire tenc_stat_wait_drain;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_tenc dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_clear           (cmd_clear),
      .cmd_clear_lane      (cmd_clear_lane),
      .opf_set_valid       (opf_set_valid),
      .tenc_set_ready      (tenc_set_ready),
      .opf_set_act         (opf_set_act),
      .opf_set_wgt         (opf_set_wgt),
      .opf_set_wgt_reuse   (opf_set_wgt_reuse),
      .opf_set_lmin        (opf_set_lmin),
      .opf_set_acc         (opf_set_acc),
      .opf_set_first       (opf_set_first),
      .opf_set_last        (opf_set_last),
      .opf_set_row_mask    (opf_set_row_mask),
      .opf_set_col_mask    (opf_set_col_mask),
      .opf_set_tag         (opf_set_tag),
      .tenc_col_valid      (tenc_col_valid),
      .tenc_col_sign       (tenc_col_sign),
      .tenc_col_exp        (tenc_col_exp),
      .tenc_row_valid      (tenc_row_valid),
      .tenc_row_sign       (tenc_row_sign),
      .tenc_row_exp        (tenc_row_exp),
      .tenc_cyc_valid      (tenc_cyc_valid),
      .tenc_cyc_acc        (tenc_cyc_acc),
      .tenc_cyc_flush      (tenc_cyc_flush),
      .tenc_cyc_last       (tenc_cyc_last),
      .tenc_row_mask       (tenc_row_mask),
      .tenc_col_mask       (tenc_col_mask),
      .post_drain_ack      (post_drain_ack),
      .tenc_stat_step      (tenc_stat_step),
      .tenc_stat_start     (tenc_stat_start),
      .tenc_stat_pairs     (tenc_stat_pairs),
      .tenc_stat_tag       (tenc_stat_tag),
      .tenc_stat_wait_drain(tenc_stat_wait_drain)
  );

  // Run the 80 MHz clock once reset is released
  initial begin
    clk = 1'b0;
    clk_run = 1'b0;
  end
  always #6.25 clk = clk_run & ~clk;

  // Count the bits of a value that are neither 0 nor 1
  function integer unknowns;
    input [4095:0] value;
    input integer width;
    integer index;
    begin
      unknowns = 0;
      for (index = 0; index < width; index = index + 1) begin
        if (value[index] !== 1'b0 && value[index] !== 1'b1) unknowns = unknowns + 1;
      end
    end
  endfunction

  // Require a control output to be known
  task check_known;
    input [8*32-1:0] name;
    input [4095:0] value;
    input integer width;
    begin
      if (unknowns(value, width) != 0) begin
        $display("gate reset: cycle %0d %0s has %0d unknown bits", cycle, name, unknowns(value, width));
        errors = errors + 1;
      end
    end
  endtask

  // Require a control output to hold its idle value
  task check_idle;
    input [8*32-1:0] name;
    input [4095:0] value;
    input [4095:0] expected;
    input integer width;
    begin
      check_known(name, value, width);
      if (unknowns(value, width) == 0 && value !== expected) begin
        $display("gate reset: cycle %0d %0s is %0h, expected %0h", cycle, name, value, expected);
        errors = errors + 1;
      end
    end
  endtask

  // Check every control output
  task check_controls;
    begin
      check_known("tenc_set_ready", tenc_set_ready, 1);
      check_idle("tenc_col_valid", tenc_col_valid, 0, NPU_COL_LANES);
      check_idle("tenc_row_valid", tenc_row_valid, 0, NPU_ROW_LANES);
      check_idle("tenc_cyc_valid", tenc_cyc_valid, 1'b0, 1);
      check_known("tenc_cyc_acc", tenc_cyc_acc, 1);
      check_known("tenc_cyc_flush", tenc_cyc_flush, 1);
      check_known("tenc_cyc_last", tenc_cyc_last, 1);
      check_known("tenc_row_mask", tenc_row_mask, NPU_ROWS);
      check_known("tenc_col_mask", tenc_col_mask, NPU_COLS);
      check_idle("tenc_stat_step", tenc_stat_step, 1'b0, 1);
      check_idle("tenc_stat_start", tenc_stat_start, 1'b0, 1);
      check_known("tenc_stat_wait_drain", tenc_stat_wait_drain, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    cmd_clear = 1'b0;
    cmd_clear_lane = {NPU_LANES{1'b0}};
    opf_set_valid = 1'b0;
    opf_set_act = {NPU_COL_OPD_W{1'bx}};
    opf_set_wgt = {NPU_ROW_OPD_W{1'bx}};
    opf_set_wgt_reuse = 1'bx;
    opf_set_lmin = {NPU_LEN_W{1'bx}};
    opf_set_acc = 1'bx;
    opf_set_first = 1'bx;
    opf_set_last = 1'bx;
    opf_set_row_mask = {NPU_ROWS{1'bx}};
    opf_set_col_mask = {NPU_COLS{1'bx}};
    opf_set_tag = {NPU_TAG_W{1'bx}};
    post_drain_ack = 1'b0;

    // Keep the clock stopped so that only the reset clears the state
    $display("gate reset: holding reset for %0.1f ns from unknown state", RESET_TIME);
    #(RESET_TIME);
    check_controls;

    // Release reset, then start the clock
    rst_n = 1'b1;
    #1.0;
    clk_run = 1'b1;
    $display("gate reset: reset released");

    // Check the controls on every idle cycle
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls;
    end
    $display("gate reset: %0d idle cycles checked", IDLE_CYCLES);

    // Report unknown data outputs, which carry no meaning while idle
    unknown_bits = unknowns(tenc_col_sign, NPU_COL_LANES);
    $display("gate reset: tenc_col_sign has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(tenc_col_exp, (NPU_COL_LANES*NPU_EXP_W));
    $display("gate reset: tenc_col_exp has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(tenc_row_sign, NPU_ROW_LANES);
    $display("gate reset: tenc_row_sign has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(tenc_row_exp, (NPU_ROW_LANES*NPU_EXP_W));
    $display("gate reset: tenc_row_exp has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(tenc_stat_pairs, NPU_PAIRS_W);
    $display("gate reset: tenc_stat_pairs has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(tenc_stat_tag, NPU_TAG_W);
    $display("gate reset: tenc_stat_tag has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
