// Reference stop tag for the DMA proofs

module wf_dma_stop_ref (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       rd_err,
    input  wire [3:0] rd_err_tag,
    input  wire       wr_err,
    input  wire [3:0] wr_err_tag,
    input  wire       addr_valid,
    output reg        stop_valid,
    output reg  [3:0] stop_tag,
    output reg        addr_seen
);

  // Pick the earliest of this cycle's errors and the kept tag
  wire [3:0] rd_gap = rd_err_tag - stop_tag;
  wire       rd_first = rd_err && (!stop_valid || rd_gap[3]);
  wire [3:0] pair_tag = rd_first ? rd_err_tag : stop_tag;
  wire [3:0] wr_gap = wr_err_tag - pair_tag;
  wire       wr_first = wr_err && (!(stop_valid || rd_err) || wr_gap[3]);

  // Keep the earliest error tag so far, and whether an address was presented last cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_valid <= 1'b0;
      stop_tag   <= 4'd0;
      addr_seen  <= 1'b0;
    end else begin
      stop_valid <= stop_valid || rd_err || wr_err;
      stop_tag   <= wr_first ? wr_err_tag : pair_tag;
      addr_seen  <= addr_valid;
    end
  end

endmodule
