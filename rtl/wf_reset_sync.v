// Reset synchronizer

module wf_reset_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg sync_meta;
  reg sync_out;

  // Assert at once, release on the second edge
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_meta <= 1'b0;
      sync_out  <= 1'b0;
    end else begin
      sync_meta <= 1'b1;
      sync_out  <= sync_meta;
    end
  end

  assign rst_out_n = sync_out;

endmodule
