// Chirp credit proof harness

module wf_rdr_seq_credit_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       chirp_tick,
    input wire       credit_clr,
    input wire       credit_take,
    input wire       credit_settle,
    input wire [6:0] credit_unused
);

  wire [15:0] credit_count;
  wire [15:0] credit_debt;
  wire credit_avail;
  wire credit_ovf;

  // Start in reset
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  always @(*) if (formal_init) assume (!rst_n);

  // Take credits as the pass sequencer does: only when one is held, never while settling, and
  // leave at most D = 64 chirps unused
  always @(*) begin
    if (credit_take) assume (credit_avail && !credit_settle);
    assume (credit_unused <= 7'd64);
  end

  wf_rdr_seq_credit u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .chirp_tick   (chirp_tick),
      .credit_clr   (credit_clr),
      .credit_take  (credit_take),
      .credit_settle(credit_settle),
      .credit_unused(credit_unused),
      .credit_count (credit_count),
      .credit_debt  (credit_debt),
      .credit_avail (credit_avail),
      .credit_ovf   (credit_ovf)
  );

  wf_rdr_seq_credit_props u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .chirp_tick   (chirp_tick),
      .credit_clr   (credit_clr),
      .credit_take  (credit_take),
      .credit_settle(credit_settle),
      .credit_unused(credit_unused),
      .credit_count (credit_count),
      .credit_debt  (credit_debt),
      .credit_avail (credit_avail),
      .credit_ovf   (credit_ovf)
  );

endmodule
