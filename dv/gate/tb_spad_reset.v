// Gate-level reset test of the scratchpad

`timescale 1ns / 1ps

module tb_spad_reset;

  `include "wf_params.vh"

  localparam integer ACT_MACROS = 2;
  localparam integer ACT_BANK_W = $clog2(SPAD_ACT_BANKS);
  localparam integer WGT_BANK_W = $clog2(SPAD_WGT_BANKS);
  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  reg [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr;
  wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] spad_act_rd_data;
  reg [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  reg [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr;
  wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] spad_wgt_rd_data;
  reg [SPAD_ACT_BANKS-1:0] post_wr_valid;
  reg [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] post_wr_addr;
  reg [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] post_wr_data;
  wire [SPAD_ACT_BANKS-1:0] spad_post_wr_ready;
  wire [SPAD_ACT_BANKS-1:0] spad_post_wr_done;
  reg dma_act_wr_valid;
  reg [ACT_BANK_W-1:0] dma_act_wr_bank;
  reg [SPAD_ACT_AW-1:0] dma_act_wr_addr;
  reg [SPAD_WORD_W-1:0] dma_act_wr_data;
  wire spad_dma_act_wr_ready;
  wire [SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  reg dma_wgt_wr_valid;
  reg [WGT_BANK_W-1:0] dma_wgt_wr_bank;
  reg [SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  reg [SPAD_WORD_W-1:0] dma_wgt_wr_data;
  wire spad_dma_wgt_wr_ready;
  wire [SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  reg dma_act_rd_valid;
  reg [ACT_BANK_W-1:0] dma_act_rd_bank;
  reg [SPAD_ACT_AW-1:0] dma_act_rd_addr;
  wire spad_dma_rd_ready;
  wire spad_dma_rd_data_valid;
  wire [SPAD_WORD_W-1:0] spad_dma_rd_data;
  reg [SPAD_ACT_BANKS*ACT_MACROS-1:0] pwr_act_sleep;
  reg [SPAD_WGT_BANKS-1:0] pwr_wgt_sleep;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_spad dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .opf_act_rd_en         (opf_act_rd_en),
      .opf_act_rd_addr       (opf_act_rd_addr),
      .spad_act_rd_data      (spad_act_rd_data),
      .opf_wgt_rd_en         (opf_wgt_rd_en),
      .opf_wgt_rd_addr       (opf_wgt_rd_addr),
      .spad_wgt_rd_data      (spad_wgt_rd_data),
      .post_wr_valid         (post_wr_valid),
      .post_wr_addr          (post_wr_addr),
      .post_wr_data          (post_wr_data),
      .spad_post_wr_ready    (spad_post_wr_ready),
      .spad_post_wr_done     (spad_post_wr_done),
      .dma_act_wr_valid      (dma_act_wr_valid),
      .dma_act_wr_bank       (dma_act_wr_bank),
      .dma_act_wr_addr       (dma_act_wr_addr),
      .dma_act_wr_data       (dma_act_wr_data),
      .spad_dma_act_wr_ready (spad_dma_act_wr_ready),
      .spad_dma_act_wr_done  (spad_dma_act_wr_done),
      .dma_wgt_wr_valid      (dma_wgt_wr_valid),
      .dma_wgt_wr_bank       (dma_wgt_wr_bank),
      .dma_wgt_wr_addr       (dma_wgt_wr_addr),
      .dma_wgt_wr_data       (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready (spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done  (spad_dma_wgt_wr_done),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (dma_act_rd_bank),
      .dma_act_rd_addr       (dma_act_rd_addr),
      .spad_dma_rd_ready     (spad_dma_rd_ready),
      .spad_dma_rd_data_valid(spad_dma_rd_data_valid),
      .spad_dma_rd_data      (spad_dma_rd_data),
      .pwr_act_sleep         (pwr_act_sleep),
      .pwr_wgt_sleep         (pwr_wgt_sleep)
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
      check_known("spad_post_wr_ready", spad_post_wr_ready, SPAD_ACT_BANKS);
      check_idle("spad_post_wr_done", spad_post_wr_done, 8'd0, SPAD_ACT_BANKS);
      check_known("spad_dma_act_wr_ready", spad_dma_act_wr_ready, 1);
      check_idle("spad_dma_act_wr_done", spad_dma_act_wr_done, 8'd0, SPAD_ACT_BANKS);
      check_known("spad_dma_wgt_wr_ready", spad_dma_wgt_wr_ready, 1);
      check_idle("spad_dma_wgt_wr_done", spad_dma_wgt_wr_done, 4'd0, SPAD_WGT_BANKS);
      check_known("spad_dma_rd_ready", spad_dma_rd_ready, 1);
      check_idle("spad_dma_rd_data_valid", spad_dma_rd_data_valid, 1'b0, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    opf_act_rd_en = {SPAD_ACT_BANKS{1'b0}};
    opf_act_rd_addr = {(SPAD_ACT_BANKS*SPAD_ACT_AW){1'bx}};
    opf_wgt_rd_en = {SPAD_WGT_BANKS{1'b0}};
    opf_wgt_rd_addr = {(SPAD_WGT_BANKS*SPAD_WGT_AW){1'bx}};
    post_wr_valid = {SPAD_ACT_BANKS{1'b0}};
    post_wr_addr = {(SPAD_ACT_BANKS*SPAD_ACT_AW){1'bx}};
    post_wr_data = {(SPAD_ACT_BANKS*SPAD_WORD_W){1'bx}};
    dma_act_wr_valid = 1'b0;
    dma_act_wr_bank = {ACT_BANK_W{1'b0}};
    dma_act_wr_addr = {SPAD_ACT_AW{1'bx}};
    dma_act_wr_data = {SPAD_WORD_W{1'bx}};
    dma_wgt_wr_valid = 1'b0;
    dma_wgt_wr_bank = {WGT_BANK_W{1'b0}};
    dma_wgt_wr_addr = {SPAD_WGT_AW{1'bx}};
    dma_wgt_wr_data = {SPAD_WORD_W{1'bx}};
    dma_act_rd_valid = 1'b0;
    dma_act_rd_bank = {ACT_BANK_W{1'b0}};
    dma_act_rd_addr = {SPAD_ACT_AW{1'bx}};
    pwr_act_sleep = {(SPAD_ACT_BANKS*ACT_MACROS){1'b0}};
    pwr_wgt_sleep = {SPAD_WGT_BANKS{1'b0}};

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
    unknown_bits = unknowns(spad_act_rd_data, (SPAD_ACT_BANKS*SPAD_WORD_W));
    $display("gate reset: spad_act_rd_data has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(spad_wgt_rd_data, (SPAD_WGT_BANKS*SPAD_WORD_W));
    $display("gate reset: spad_wgt_rd_data has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(spad_dma_rd_data, SPAD_WORD_W);
    $display("gate reset: spad_dma_rd_data has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
