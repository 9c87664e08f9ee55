// Chirp credit properties

module wf_rdr_seq_credit_props (
    input wire        clk,
    input wire        rst_n,
    input wire        chirp_tick,
    input wire        credit_clr,
    input wire        credit_take,
    input wire        credit_settle,
    input wire [ 6:0] credit_unused,
    input wire [15:0] credit_count,
    input wire [15:0] credit_debt,
    input wire        credit_avail,
    input wire        credit_ovf
);

  // Predict COUNT and DEBT from the balance COUNT - DEBT, which a tick raises and a take or
  // the unused chirps of a failed frame lower, limited to 65535 either way
  reg signed [18:0] balance_next;
  reg [15:0] count_next;
  reg [15:0] debt_next;
  reg ovf_next;

  always @(*) begin
    balance_next = $signed({3'd0, credit_count}) - $signed({3'd0, credit_debt}) +
        (chirp_tick ? 19'sd1 : 19'sd0) - (credit_take ? 19'sd1 : 19'sd0) -
        (credit_settle ? $signed({12'd0, credit_unused}) : 19'sd0);
    if (balance_next > 19'sd65535) balance_next = 19'sd65535;
    if (balance_next < -19'sd65535) balance_next = -19'sd65535;
    count_next = (balance_next > 19'sd0) ? balance_next[15:0] : 16'd0;
    debt_next = (balance_next < 19'sd0) ? 16'(-balance_next) : 16'd0;
    ovf_next = chirp_tick && !credit_take && (credit_debt == 16'd0) && (credit_count == 16'hFFFF);
    if (credit_clr) begin
      count_next = 16'd0;
      debt_next  = 16'd0;
      ovf_next   = 1'b0;
    end
  end

  reg expect_valid;
  reg [15:0] count_expect;
  reg [15:0] debt_expect;
  reg ovf_expect;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
    end else begin
      expect_valid <= 1'b1;
      count_expect <= count_next;
      debt_expect  <= debt_next;
      ovf_expect   <= ovf_next;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Arithmetic of every cycle, which also rules out wrapping below 0 or above 65535
      if (expect_valid) begin
        assert (credit_count == count_expect);
        assert (credit_debt == debt_expect);

        // Overflow is flagged exactly for a tick counted at 65535
        assert (credit_ovf == ovf_expect);
      end

      // COUNT and DEBT are never both held, and a credit is available exactly when COUNT is
      assert (credit_count == 16'd0 || credit_debt == 16'd0);
      assert (credit_avail == (credit_count != 16'd0));
    end
  end

endmodule
