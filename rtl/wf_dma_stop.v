// DMA error stop tag

module wf_dma_stop #(
    parameter integer TAG_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,
    input  wire             rd_err,
    input  wire [TAG_W-1:0] rd_tag,
    input  wire             wr_err,
    input  wire [TAG_W-1:0] wr_tag,
    output reg              stop_valid,
    output reg  [TAG_W-1:0] stop_tag
);

  // Pick the earliest of this cycle's errors and the kept tag
  wire [TAG_W-1:0] rd_gap = rd_tag - stop_tag;
  wire rd_first = rd_err && (!stop_valid || rd_gap[TAG_W-1]);
  wire [TAG_W-1:0] pair_tag = rd_first ? rd_tag : stop_tag;
  wire [TAG_W-1:0] wr_gap = wr_tag - pair_tag;
  wire wr_first = wr_err && (!(stop_valid || rd_err) || wr_gap[TAG_W-1]);

  // Keep the earliest error tag since the last clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_valid <= 1'b0;
      stop_tag   <= {TAG_W{1'b0}};
    end else if (clr) begin
      stop_valid <= 1'b0;
    end else begin
      stop_valid <= stop_valid || rd_err || wr_err;
      stop_tag   <= wr_first ? wr_tag : pair_tag;
    end
  end

endmodule
