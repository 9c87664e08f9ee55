// Radar chirp credit counter

module wf_rdr_seq_credit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        chirp_tick,
    input  wire        credit_clr,
    input  wire        credit_take,
    input  wire        credit_settle,
    input  wire [ 6:0] credit_unused,
    output reg  [15:0] credit_count,
    output reg  [15:0] credit_debt,
    output wire        credit_avail,
    output reg         credit_ovf
);

  localparam [15:0] COUNT_MAX = 16'hFFFF;

  // Apply the tick and the take
  // COUNT and DEBT are never both nonzero, because a tick pays the debt
  // before it counts and a settle only adds debt once COUNT is empty.
  wire tick_pays = chirp_tick && (credit_debt != 16'd0);
  wire tick_counts = chirp_tick && (credit_debt == 16'd0);
  wire tick_lost = tick_counts && !credit_take && (credit_count == COUNT_MAX);
  wire [15:0] debt_ticked = credit_debt - {15'd0, tick_pays};
  reg [15:0] count_ticked;

  always @(*) begin
    count_ticked = credit_count;
    if (tick_counts && !credit_take && !tick_lost) count_ticked = credit_count + 16'd1;
    else if (credit_take && !tick_counts) count_ticked = credit_count - 16'd1;
  end

  // Remove the unused credits of a failed frame
  // No credit is taken in a settle cycle, so the tick and the removal are
  // folded into three-input sums computed side by side.
  wire [17:0] settle_count = {2'd0, credit_count} + {17'd0, chirp_tick} - {11'd0, credit_unused};
  wire [17:0] settle_debt = {2'd0, credit_debt} + {11'd0, credit_unused} - {17'd0, chirp_tick};
  wire settle_covered = (credit_debt == 16'd0) && !settle_count[17];
  wire [17:0] settle_gap = {11'd0, credit_unused} - {2'd0, credit_count} - {17'd0, chirp_tick};
  wire [17:0] settle_short = (credit_debt == 16'd0) ? settle_gap : settle_debt;
  wire settle_capped = |settle_short[17:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= 16'd0;
      credit_debt  <= 16'd0;
      credit_ovf   <= 1'b0;
    end else if (credit_clr) begin
      credit_count <= 16'd0;
      credit_debt  <= 16'd0;
      credit_ovf   <= 1'b0;
    end else begin
      credit_ovf <= tick_lost;
      if (credit_settle && settle_covered) begin
        credit_count <= settle_count[16] ? COUNT_MAX : settle_count[15:0];
        credit_debt  <= 16'd0;
      end else if (credit_settle) begin
        credit_count <= 16'd0;
        credit_debt  <= settle_capped ? COUNT_MAX : settle_short[15:0];
      end else begin
        credit_count <= count_ticked;
        credit_debt  <= debt_ticked;
      end
    end
  end

  assign credit_avail = credit_count != 16'd0;

endmodule
