// Clock gate wrapper

module wf_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef WF_ASIC
  // The IHP cell has no test pin, so test_en is merged into its gate input.
  sg13g2_lgcp_1 u_cell (
      .GCLK(gclk),
      .CLK (clk),
      .GATE(en | test_en)
  );
`else
  reg gate_open;

  // Latch enable while clock is low
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) gate_open = en | test_en;
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & gate_open;
`endif

endmodule
