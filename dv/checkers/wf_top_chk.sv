// Top-level port checker
`timescale 1ns / 1ps

module wf_top_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic        awvalid,
    input logic        awready,
    input logic        wvalid,
    input logic        wready,
    input logic        bready,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic        arvalid,
    input logic        arready,
    input logic        rready,
    input logic        irq
);

  `include "wf_regs.vh"

  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;
  longint cycle = 0;

  // Count edges since rst_n rose; the block leaves reset on the second one
  int release_edges = 3;
  int edges_high;
  wire out_of_reset = edges_high >= release_edges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_high <= 0;
    else if (edges_high < release_edges) edges_high <= edges_high + 1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Random initial state keeps an internal reset low without an edge until the first clock, so
  // the reset rules wait for one clock edge in reset before they apply.
  logic armed = 0;
  always @(posedge clk) if (!rst_n) armed <= 1;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("top checker at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_top_chk: ERROR %s", cycle, text);
  endfunction

  initial begin
    void'($value$plusargs("reset_release_edges=%d", release_edges));
  end

  // Levels in the order pready, arvalid, awvalid, wvalid, rready, bready, irq
  wire [6:0] port_levels = {pready, arvalid, awvalid, wvalid, rready, bready, irq};

  // Outputs in reset
  always @(negedge rst_n) begin
    #1ps;
    if (armed && port_levels !== 7'b0)
      report($sformatf("port levels %b right after reset assertion", port_levels));
  end

  property p_quiet_in_reset;
    @(posedge clk) (armed && !out_of_reset) |-> port_levels == 7'b0;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else report($sformatf("port levels %b in reset", port_levels));

  // APB completes with zero wait states outside reset
  a_apb_zero_wait :
  assert property (@(posedge clk) (out_of_reset && psel && penable) |-> pready)
  else report($sformatf("APB access to %03h waited outside reset", paddr));

  // Interrupt enable shadow, kept from APB writes
  logic [IRQ_W-1:0] enable_shadow;
  logic [IRQ_W-1:0] enable_prev;
  wire apb_done = psel && penable && pready && out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_shadow <= '0;
      enable_prev   <= '0;
    end else begin
      enable_prev <= enable_shadow;
      if (apb_done && pwrite && !pslverr && paddr == REG_IRQ_ENABLE && pstrb[0])
        enable_shadow <= pwdata[IRQ_W-1:0];
    end
  end

  // A level lags its cause by at most one cycle, so the rule looks at two samples
  a_irq_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (out_of_reset && enable_shadow == 0 && enable_prev == 0) |-> !irq)
  else report("irq high while every interrupt is disabled");

  // IRQ reads against the level
  logic status_pending;
  logic status_expect;
  logic status_irq;
  logic [IRQ_W-1:0] status_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_pending <= 0;
      status_expect <= 0;
      status_irq <= 0;
      status_value <= '0;
    end else begin
      status_pending <= 0;
      if (status_pending && status_irq != status_expect && irq != status_expect)
        report(
            $sformatf(
            "irq %b after IRQ_STATUS read %h with IRQ_ENABLE %h", irq, status_value, enable_shadow
            ));
      if (apb_done && !pwrite && !pslverr && paddr == REG_IRQ_STATUS) begin
        status_pending <= 1;
        status_value <= prdata[IRQ_W-1:0];
        status_expect <= |(prdata[IRQ_W-1:0] & enable_shadow);
        status_irq <= irq;
      end
      if (apb_done && !pwrite && !pslverr && paddr == REG_IRQ_ENABLE &&
          prdata[IRQ_W-1:0] != enable_shadow)
        report($sformatf("IRQ_ENABLE read %h, written %h", prdata[IRQ_W-1:0], enable_shadow));
    end
  end

endmodule

bind wf_npu_top wf_top_chk u_top_chk (.*);
