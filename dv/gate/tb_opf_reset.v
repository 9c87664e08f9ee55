// Gate-level reset test of the operand fetch

`timescale 1ns / 1ps

module tb_opf_reset;

  `include "wf_params.vh"
  `include "wf_ctx.vh"

  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg cmd_cmp_valid;
  reg [CCMD_W-1:0] cmd_cmp_cmd;
  wire opf_cmp_ready;
  reg cmd_flush;
  reg cmd_clear;
  reg [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  reg [SPAD_ACT_SLOTS-1:0] tok_act_full;
  reg [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_act_rows;
  reg [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  wire [SPAD_ACT_SLOTS-1:0] opf_act_release;
  wire [SPAD_WGT_SLOTS-1:0] opf_wgt_release;
  wire [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr;
  reg [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] spad_act_rd_data;
  wire [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  wire [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr;
  reg [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] spad_wgt_rd_data;
  wire opf_set_valid;
  reg tenc_set_ready;
  wire [NPU_COL_OPD_W-1:0] opf_set_act;
  wire [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  wire opf_set_wgt_reuse;
  wire [NPU_LEN_W-1:0] opf_set_lmin;
  wire opf_set_acc;
  wire opf_set_first;
  wire opf_set_last;
  wire [NPU_ROWS-1:0] opf_set_row_mask;
  wire [NPU_COLS-1:0] opf_set_col_mask;
  wire [NPU_TAG_W-1:0] opf_set_tag;
  wire opf_pass_valid;
  wire [PASS_W-1:0] opf_pass;
  reg post_pass_ready;
  wire opf_stat_wait_dma;
  wire [NPU_TAG_W-1:0] opf_stat_tag;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_opf dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_cmp_valid    (cmd_cmp_valid),
      .cmd_cmp_cmd      (cmd_cmp_cmd),
      .opf_cmp_ready    (opf_cmp_ready),
      .cmd_flush        (cmd_flush),
      .cmd_clear        (cmd_clear),
      .tok_act_use      (tok_act_use),
      .tok_act_full     (tok_act_full),
      .tok_act_rows     (tok_act_rows),
      .tok_wgt_full     (tok_wgt_full),
      .opf_act_release  (opf_act_release),
      .opf_wgt_release  (opf_wgt_release),
      .opf_act_rd_en    (opf_act_rd_en),
      .opf_act_rd_addr  (opf_act_rd_addr),
      .spad_act_rd_data (spad_act_rd_data),
      .opf_wgt_rd_en    (opf_wgt_rd_en),
      .opf_wgt_rd_addr  (opf_wgt_rd_addr),
      .spad_wgt_rd_data (spad_wgt_rd_data),
      .opf_set_valid    (opf_set_valid),
      .tenc_set_ready   (tenc_set_ready),
      .opf_set_act      (opf_set_act),
      .opf_set_wgt      (opf_set_wgt),
      .opf_set_wgt_reuse(opf_set_wgt_reuse),
      .opf_set_lmin     (opf_set_lmin),
      .opf_set_acc      (opf_set_acc),
      .opf_set_first    (opf_set_first),
      .opf_set_last     (opf_set_last),
      .opf_set_row_mask (opf_set_row_mask),
      .opf_set_col_mask (opf_set_col_mask),
      .opf_set_tag      (opf_set_tag),
      .opf_pass_valid   (opf_pass_valid),
      .opf_pass         (opf_pass),
      .post_pass_ready  (post_pass_ready),
      .opf_stat_wait_dma(opf_stat_wait_dma),
      .opf_stat_tag     (opf_stat_tag)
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
      check_known("opf_cmp_ready", opf_cmp_ready, 1);
      check_idle("opf_act_release", opf_act_release, 4'd0, SPAD_ACT_SLOTS);
      check_idle("opf_wgt_release", opf_wgt_release, 2'd0, SPAD_WGT_SLOTS);
      check_known("opf_act_rd_en", opf_act_rd_en, SPAD_ACT_BANKS);
      check_known("opf_wgt_rd_en", opf_wgt_rd_en, SPAD_WGT_BANKS);
      check_idle("opf_set_valid", opf_set_valid, 1'b0, 1);
      check_known("opf_set_wgt_reuse", opf_set_wgt_reuse, 1);
      check_known("opf_set_acc", opf_set_acc, 1);
      check_known("opf_set_first", opf_set_first, 1);
      check_known("opf_set_last", opf_set_last, 1);
      check_known("opf_set_row_mask", opf_set_row_mask, NPU_ROWS);
      check_known("opf_set_col_mask", opf_set_col_mask, NPU_COLS);
      check_idle("opf_pass_valid", opf_pass_valid, 1'b0, 1);
      check_known("opf_stat_wait_dma", opf_stat_wait_dma, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    cmd_cmp_valid = 1'b0;
    cmd_cmp_cmd = {CCMD_W{1'bx}};
    cmd_flush = 1'b0;
    cmd_clear = 1'b0;
    tok_act_use = {(SPAD_ACT_SLOTS*SPAD_TICKET_W){1'b0}};
    tok_act_full = {SPAD_ACT_SLOTS{1'b0}};
    tok_act_rows = {(SPAD_ACT_SLOTS*SPAD_ROWS_W){1'b0}};
    tok_wgt_full = {SPAD_WGT_SLOTS{1'b0}};
    spad_act_rd_data = {(SPAD_ACT_BANKS*SPAD_WORD_W){1'bx}};
    spad_wgt_rd_data = {(SPAD_WGT_BANKS*SPAD_WORD_W){1'bx}};
    tenc_set_ready = 1'b0;
    post_pass_ready = 1'b0;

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
    unknown_bits = unknowns(opf_act_rd_addr, (SPAD_ACT_BANKS*SPAD_ACT_AW));
    $display("gate reset: opf_act_rd_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_wgt_rd_addr, (SPAD_WGT_BANKS*SPAD_WGT_AW));
    $display("gate reset: opf_wgt_rd_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_set_act, NPU_COL_OPD_W);
    $display("gate reset: opf_set_act has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_set_wgt, NPU_ROW_OPD_W);
    $display("gate reset: opf_set_wgt has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_set_lmin, NPU_LEN_W);
    $display("gate reset: opf_set_lmin has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_set_tag, NPU_TAG_W);
    $display("gate reset: opf_set_tag has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_pass, PASS_W);
    $display("gate reset: opf_pass has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(opf_stat_tag, NPU_TAG_W);
    $display("gate reset: opf_stat_tag has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
