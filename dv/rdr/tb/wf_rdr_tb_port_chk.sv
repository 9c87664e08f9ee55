// Radar register and reset port checker
`timescale 1ns / 1ps

module wf_rdr_tb_port_chk #(
    parameter int RELEASE_EDGES = 3
) (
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
    input logic        arvalid,
    input logic        awvalid,
    input logic        wvalid,
    input logic        rready,
    input logic        bready,
    input logic        irq
);

  `include "wf_rdr_regs.vh"

  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;
  longint cycle = 0;
  longint irq_checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("port checker at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_rdr_tb_port_chk: ERROR %s", cycle, text);
  endfunction

  // Count edges since rst_n rose; the ports leave reset on the third
  int edges_high = 0;
  wire out_of_reset = edges_high >= RELEASE_EDGES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_high <= 0;
    else if (edges_high < RELEASE_EDGES) edges_high <= edges_high + 1;
  end

  // Arm the reset rules after one edge in reset, because flops start from random values and
  // a synchronized reset that starts low has had no edge to clear them
  logic armed = 0;
  always @(posedge clk) if (!rst_n) armed <= 1;

  // Levels in the order pready, arvalid, awvalid, wvalid, rready, bready, irq
  wire [6:0] port_levels = {pready, arvalid, awvalid, wvalid, rready, bready, irq};

  // Check outputs right after reset assertion and until the ports leave reset
  always @(negedge rst_n) begin
    #1ps;
    if (armed && port_levels !== 7'b0)
      report($sformatf("port levels %b right after reset assertion", port_levels));
  end

  always @(posedge clk) begin
    if (armed && !out_of_reset && port_levels !== 7'b0)
      report($sformatf("port levels %b while in reset", port_levels));
  end

  function automatic bit mapped(input logic [11:0] addr);
    case (addr)
      RDR_REG_ID, RDR_REG_VERSION, RDR_REG_CTRL, RDR_REG_STATUS, RDR_REG_IRQ_STATUS,
      RDR_REG_IRQ_ENABLE, RDR_REG_FRAME_ADDR, RDR_REG_FRAME_PUSH, RDR_REG_ERR_INFO,
      RDR_REG_FRAMES_DONE, RDR_REG_CREDITS, RDR_REG_CONST_SIZE, RDR_REG_CONST_MEM:
      return 1;
      default: return 0;
    endcase
  endfunction

  // Mirror IRQ_ENABLE from the writes seen on the bus
  logic [RDR_IRQ_W-1:0] enable_mirror;
  logic irq_before;

  wire access_done = psel && penable && pready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_mirror <= '0;
      irq_before <= 0;
    end else begin
      irq_before <= irq;
      if (access_done) begin

        // Check the error response against the register map
        if (pslverr !== !mapped(paddr)) begin
          string kind;
          kind = pwrite ? "write" : "read";
          report($sformatf("%s %03h completed with PSLVERR %b", kind, paddr, pslverr));
        end

        if (pwrite && paddr == RDR_REG_IRQ_ENABLE && pstrb[0] && !pslverr)
          enable_mirror <= pwdata[RDR_IRQ_W-1:0];

        if (!pwrite && !pslverr) begin
          case (paddr)

            // Compare irq with the status just read; a registered read may lag one cycle
            RDR_REG_IRQ_STATUS: begin
              bit expected;
              expected = |(prdata[RDR_IRQ_W-1:0] & enable_mirror);
              irq_checks++;
              if (irq !== expected && irq_before !== expected)
                report($sformatf(
                       "irq %b with IRQ_STATUS %08h and IRQ_ENABLE %h", irq, prdata, enable_mirror));
            end
            RDR_REG_IRQ_ENABLE: begin
              if (prdata[RDR_IRQ_W-1:0] !== enable_mirror)
                report($sformatf(
                       "IRQ_ENABLE read %08h, last written %h", prdata, enable_mirror));
            end

            // Check the constant and write-only fields
            RDR_REG_ID:
            if (prdata !== RDR_ID_VALUE) report($sformatf("ID read %08h", prdata));
            RDR_REG_VERSION:
            if (prdata !== RDR_VERSION_VALUE) report($sformatf("VERSION read %08h", prdata));
            RDR_REG_CONST_SIZE:
            if (prdata !== RDR_CONST_SIZE_VALUE) report($sformatf("CONST_SIZE read %08h", prdata));
            RDR_REG_CONST_MEM:
            if (prdata !== RDR_CONST_MEM_VALUE) report($sformatf("CONST_MEM read %08h", prdata));
            RDR_REG_FRAME_PUSH:
            if (prdata !== 32'h0) report($sformatf("FRAME_PUSH read %08h", prdata));
            RDR_REG_FRAME_ADDR:
            if (prdata[2:0] !== 3'b000) report($sformatf("FRAME_ADDR read %08h", prdata));
            RDR_REG_CTRL:
            if (prdata[RDR_CTRL_ABORT_BIT] !== 1'b0 || prdata[RDR_CTRL_CREDIT_CLR_BIT] !== 1'b0)
              report($sformatf("CTRL read %08h with ABORT or CREDIT_CLR set", prdata));
            default: ;
          endcase
        end
      end
    end
  end

endmodule
