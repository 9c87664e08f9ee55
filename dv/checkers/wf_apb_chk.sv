// APB slave protocol checker

module wf_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr
);

  // Setup phase is followed by the access phase
  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by access phase");

  a_enable_sel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("APB penable without psel");

  // Hold the transfer while the slave waits. PWDATA and PSTRB carry nothing in a read, so
  // they are held only in a write.
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  ) && $stable(
      pstrb
  )))
  else $error("APB transfer changed while waiting");

  // Skip the first edge, where a flop that powered up without a reset edge is still unknown
  logic armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // No transfer completes while the block is in reset
  a_reset_ready :
  assert property (@(posedge clk) armed && !rst_n |-> !pready)
  else $error("APB pready high in reset");

  a_err_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("APB pslverr outside an access");

endmodule

bind wf_regs wf_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pready (pready),
    .pslverr(pslverr)
);
