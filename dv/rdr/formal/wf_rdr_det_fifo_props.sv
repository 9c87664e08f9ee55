// Detection FIFO properties

module wf_rdr_det_fifo_props (
    input wire       clk,
    input wire       rst_n,
    input wire       det_push,
    input wire       wr_ready,
    input wire [7:0] pushed,
    input wire       rd_valid,
    input wire       rd_ready,
    input wire [7:0] rd_data,
    input wire [3:0] level
);

  // Detections taken by the angle unit, and cycles a held detection waits to be shown
  reg [7:0] taken;
  reg [2:0] hidden;
  wire pop = rd_valid && rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken  <= 8'd0;
      hidden <= 3'd0;
    end else begin
      if (pop) taken <= taken + 8'd1;
      hidden <= (level != 4'd0 && !rd_valid) ? hidden + 3'd1 : 3'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // A pass of at most MAXDET detections never finds the FIFO full
      if (det_push) assert (wr_ready);

      // Detections leave in push order, each once, and a held one is shown within 3 cycles
      if (rd_valid) assert (rd_data == taken);
      assert ({4'd0, level} == pushed - taken);
      assert (hidden <= 3'd3);
    end
  end

endmodule
