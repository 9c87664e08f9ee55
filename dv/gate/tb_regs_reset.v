// Gate-level reset test of the register block

`timescale 1ns / 1ps

module tb_regs_reset;

  `include "wf_params.vh"

  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire regs_enable;
  wire regs_abort;
  wire regs_pwr_en;
  wire regs_push_valid;
  wire [31:0] regs_push_addr;
  wire [7:0] regs_push_count;
  wire regs_status_pending;
  reg cmd_push_err;
  reg cmd_ev_job_done;
  reg cmd_ev_error;
  reg cmd_ev_abort_done;
  reg [7:0] cmd_err_code;
  reg [7:0] cmd_err_layer;
  reg [7:0] cmd_err_job;
  reg cmd_busy;
  reg cmd_draining;
  reg [2:0] cmd_qlevel;
  wire irq;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_regs dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .regs_enable        (regs_enable),
      .regs_abort         (regs_abort),
      .regs_pwr_en        (regs_pwr_en),
      .regs_push_valid    (regs_push_valid),
      .regs_push_addr     (regs_push_addr),
      .regs_push_count    (regs_push_count),
      .regs_status_pending(regs_status_pending),
      .cmd_push_err       (cmd_push_err),
      .cmd_ev_job_done    (cmd_ev_job_done),
      .cmd_ev_error       (cmd_ev_error),
      .cmd_ev_abort_done  (cmd_ev_abort_done),
      .cmd_err_code       (cmd_err_code),
      .cmd_err_layer      (cmd_err_layer),
      .cmd_err_job        (cmd_err_job),
      .cmd_busy           (cmd_busy),
      .cmd_draining       (cmd_draining),
      .cmd_qlevel         (cmd_qlevel),
      .irq                (irq)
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
      check_known("pready", pready, 1);
      check_known("pslverr", pslverr, 1);
      check_idle("regs_enable", regs_enable, 1'b0, 1);
      check_idle("regs_abort", regs_abort, 1'b0, 1);
      check_known("regs_pwr_en", regs_pwr_en, 1);
      check_idle("regs_push_valid", regs_push_valid, 1'b0, 1);
      check_known("regs_status_pending", regs_status_pending, 1);
      check_idle("irq", irq, 1'b0, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {12{1'bx}};
    pwdata = {32{1'bx}};
    pstrb = {4{1'bx}};
    pprot = {3{1'bx}};
    cmd_push_err = 1'b0;
    cmd_ev_job_done = 1'b0;
    cmd_ev_error = 1'b0;
    cmd_ev_abort_done = 1'b0;
    cmd_err_code = {8{1'bx}};
    cmd_err_layer = {8{1'bx}};
    cmd_err_job = {8{1'bx}};
    cmd_busy = 1'b0;
    cmd_draining = 1'b0;
    cmd_qlevel = {3{1'b0}};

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
    unknown_bits = unknowns(prdata, 32);
    $display("gate reset: prdata has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(regs_push_addr, 32);
    $display("gate reset: regs_push_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(regs_push_count, 8);
    $display("gate reset: regs_push_count has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
