// Gate-level reset test of the post-processor

`timescale 1ns / 1ps

module tb_post_reset;

  `include "wf_params.vh"
  `include "wf_ctx.vh"

  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg cmd_flush;
  reg cmd_clear;
  wire post_idle;
  reg opf_pass_valid;
  reg [PASS_W-1:0] opf_pass;
  wire post_pass_ready;
  reg arr_drain_valid;
  reg [NPU_DRAIN_W-1:0] arr_drain_data;
  wire post_drain_ack;
  wire [SPAD_ACT_BANKS-1:0] post_wr_valid;
  wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] post_wr_addr;
  wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] post_wr_data;
  reg [SPAD_ACT_BANKS-1:0] spad_post_wr_ready;
  reg [SPAD_ACT_BANKS-1:0] spad_post_wr_done;
  reg [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  reg [SPAD_ACT_SLOTS-1:0] tok_act_full;
  wire [SPAD_ACT_SLOTS-1:0] post_act_fill;
  wire [SPAD_ACT_SLOTS*POST_ROWS_W-1:0] post_act_rows;
  wire post_layer_done;
  wire [NPU_TAG_W-1:0] post_layer_done_tag;
  wire post_stat_wait_slot;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_post dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_flush          (cmd_flush),
      .cmd_clear          (cmd_clear),
      .post_idle          (post_idle),
      .opf_pass_valid     (opf_pass_valid),
      .opf_pass           (opf_pass),
      .post_pass_ready    (post_pass_ready),
      .arr_drain_valid    (arr_drain_valid),
      .arr_drain_data     (arr_drain_data),
      .post_drain_ack     (post_drain_ack),
      .post_wr_valid      (post_wr_valid),
      .post_wr_addr       (post_wr_addr),
      .post_wr_data       (post_wr_data),
      .spad_post_wr_ready (spad_post_wr_ready),
      .spad_post_wr_done  (spad_post_wr_done),
      .tok_act_use        (tok_act_use),
      .tok_act_full       (tok_act_full),
      .post_act_fill      (post_act_fill),
      .post_act_rows      (post_act_rows),
      .post_layer_done    (post_layer_done),
      .post_layer_done_tag(post_layer_done_tag),
      .post_stat_wait_slot(post_stat_wait_slot)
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
      check_idle("post_idle", post_idle, 1'b1, 1);
      check_known("post_pass_ready", post_pass_ready, 1);
      check_idle("post_drain_ack", post_drain_ack, 1'b0, 1);
      check_idle("post_wr_valid", post_wr_valid, 8'd0, SPAD_ACT_BANKS);
      check_idle("post_act_fill", post_act_fill, 4'd0, SPAD_ACT_SLOTS);
      check_known("post_act_rows", post_act_rows, (SPAD_ACT_SLOTS*POST_ROWS_W));
      check_idle("post_layer_done", post_layer_done, 1'b0, 1);
      check_known("post_stat_wait_slot", post_stat_wait_slot, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    cmd_flush = 1'b0;
    cmd_clear = 1'b0;
    opf_pass_valid = 1'b0;
    opf_pass = {PASS_W{1'bx}};
    arr_drain_valid = 1'b0;
    arr_drain_data = {NPU_DRAIN_W{1'bx}};
    spad_post_wr_ready = {SPAD_ACT_BANKS{1'b0}};
    spad_post_wr_done = {SPAD_ACT_BANKS{1'b0}};
    tok_act_use = {(SPAD_ACT_SLOTS*SPAD_TICKET_W){1'b0}};
    tok_act_full = {SPAD_ACT_SLOTS{1'b0}};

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
    unknown_bits = unknowns(post_wr_addr, (SPAD_ACT_BANKS*SPAD_ACT_AW));
    $display("gate reset: post_wr_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(post_wr_data, (SPAD_ACT_BANKS*SPAD_WORD_W));
    $display("gate reset: post_wr_data has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(post_layer_done_tag, NPU_TAG_W);
    $display("gate reset: post_layer_done_tag has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
