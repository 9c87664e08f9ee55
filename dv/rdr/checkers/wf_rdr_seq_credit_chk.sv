// Radar chirp credit checker

module wf_rdr_seq_credit_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        chirp_tick,
    input logic        credit_clr,
    input logic        credit_take,
    input logic [15:0] credit_count,
    input logic [15:0] credit_debt,
    input logic        credit_avail,
    input logic        credit_ovf
);

  // The arithmetic, the exclusion of COUNT and DEBT and takes from an empty counter are
  // checked by wf_rdr_seq_chk
  wire tick_at_limit = chirp_tick && !credit_take && !credit_clr && (credit_debt == 16'd0) &&
      (credit_count == 16'hFFFF);

  // Overflow is flagged exactly for a tick counted at 65535
  a_ovf :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> credit_ovf == $past(tick_at_limit))
  else $error("wf_rdr_seq_credit_chk: credit_ovf %0d", credit_ovf);

  a_avail :
  assert property (@(posedge clk) disable iff (!rst_n) credit_avail == (credit_count != 16'd0))
  else $error("wf_rdr_seq_credit_chk: credit_avail %0d with COUNT %0d", credit_avail,
              credit_count);

endmodule

bind wf_rdr_seq_credit wf_rdr_seq_credit_chk u_wf_rdr_seq_credit_chk (.*);
