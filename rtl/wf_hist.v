// PE exponent histogram

module wf_hist (
    clk,
    rst_n,
    cmd_clear,
    pe_valid_s1,
    pe_sign_s1,
    pe_exp_s1,
    arr_flush_s2,
    hist_plane_s2,
    hist_any_s2
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Counts are kept as bit planes. Plane k holds bit k of every bin, and bin
  // b is sign * NPU_HIST_BINS + exponent, with sign 1 for negative products.
  localparam integer HIST_SLOTS = 2 * NPU_HIST_BINS;
  localparam integer HIST_W = NPU_HIST_CNT_W * HIST_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire [NPU_LANES-1:0] pe_valid_s1;
  input wire [NPU_LANES-1:0] pe_sign_s1;
  input wire [NPU_LANES*NPU_PEXP_W-1:0] pe_exp_s1;
  input wire arr_flush_s2;
  output reg [HIST_W-1:0] hist_plane_s2;
  output reg hist_any_s2;

  reg [HIST_SLOTS-1:0] hist_part[0:NPU_LANES-1][0:NPU_HIST_CNT_W-1];
  reg [HIST_SLOTS-1:0] lane_hit;
  reg [HIST_SLOTS-1:0] carry;
  reg [HIST_SLOTS-1:0] augend;
  reg [HIST_SLOTS-1:0] addend;
  reg [HIST_W-1:0] hist_plane_next;
  integer lane;
  integer span;
  integer plane;

  // Decode lanes, then count per bin in a balanced tree of plane adders
  always @(*) begin
    for (lane = 0; lane < NPU_LANES; lane = lane + 1) begin
      lane_hit = {HIST_SLOTS{1'b0}};
      if (pe_valid_s1[lane]) begin
        lane_hit = {{(HIST_SLOTS - 1) {1'b0}}, 1'b1} << pe_exp_s1[lane*NPU_PEXP_W+:NPU_PEXP_W];
        if (pe_sign_s1[lane]) lane_hit = lane_hit << NPU_HIST_BINS;
      end
      hist_part[lane][0] = lane_hit;
      for (plane = 1; plane < NPU_HIST_CNT_W; plane = plane + 1) begin
        hist_part[lane][plane] = {HIST_SLOTS{1'b0}};
      end
    end

    for (span = 1; span < NPU_LANES; span = span * 2) begin
      for (lane = 0; lane < NPU_LANES; lane = lane + 2 * span) begin
        carry = {HIST_SLOTS{1'b0}};
        for (plane = 0; plane <= $clog2(span); plane = plane + 1) begin
          augend = hist_part[lane][plane];
          addend = hist_part[lane+span][plane];
          hist_part[lane][plane] = augend ^ addend ^ carry;
          carry = (augend & addend) | (augend & carry) | (addend & carry);
        end
        hist_part[lane][$clog2(span)+1] = carry;
      end
    end

    // Restart from zero after a flush
    carry = {HIST_SLOTS{1'b0}};
    for (plane = 0; plane < NPU_HIST_CNT_W; plane = plane + 1) begin
      augend = arr_flush_s2 ? {HIST_SLOTS{1'b0}} : hist_plane_s2[plane*HIST_SLOTS+:HIST_SLOTS];
      addend = hist_part[0][plane];
      hist_plane_next[plane*HIST_SLOTS+:HIST_SLOTS] = augend ^ addend ^ carry;
      carry = (augend & addend) | (augend & carry) | (addend & carry);
    end
  end

  // Accumulate window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_plane_s2 <= {HIST_W{1'b0}};
      hist_any_s2   <= 1'b0;
    end else if (cmd_clear) begin
      hist_plane_s2 <= {HIST_W{1'b0}};
      hist_any_s2   <= 1'b0;
    end else begin
      hist_plane_s2 <= hist_plane_next;
      hist_any_s2   <= (hist_any_s2 & ~arr_flush_s2) | (|pe_valid_s1);
    end
  end

endmodule
