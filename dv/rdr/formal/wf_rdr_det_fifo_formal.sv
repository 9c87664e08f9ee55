// Detection FIFO proof harness

module wf_rdr_det_fifo_formal (
    input wire       clk,
    input wire       det_try,
    input wire       pass_start,
    input wire [3:0] maxdet_in,
    input wire       ang_ready
);

  localparam integer DEPTH = 8;

  // Start in reset
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  wire rst_n = !formal_init;

  // Count the detections of a pass and queue at most MAXDET of them, as the CFAR unit does.
  // A new pass starts only once the angle unit has taken every queued detection.
  reg [3:0] maxdet;
  reg [7:0] found;
  reg [7:0] pushed;
  wire rd_valid;
  wire [7:0] rd_data;
  wire wr_ready;
  wire [3:0] level;
  wire start = pass_start && !rd_valid;
  wire det_push = det_try && !start && ({4'd0, maxdet} > found);

  always @(*) assume (maxdet_in <= 4'd8);

  always @(posedge clk) begin
    if (!rst_n) begin
      maxdet <= 4'd0;
      found  <= 8'd0;
      pushed <= 8'd0;
    end else if (start) begin
      maxdet <= maxdet_in;
      found  <= 8'd0;
    end else begin
      if (det_try) found <= found + 8'd1;
      if (det_push) pushed <= pushed + 8'd1;
    end
  end

  wf_sram_fifo #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_dets (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(det_push),
      .wr_ready(wr_ready),
      .wr_data (pushed),
      .rd_valid(rd_valid),
      .rd_ready(ang_ready),
      .rd_data (rd_data),
      .level   (level)
  );

  wf_rdr_det_fifo_props u_props (
      .clk     (clk),
      .rst_n   (rst_n),
      .det_push(det_push),
      .wr_ready(wr_ready),
      .pushed  (pushed),
      .rd_valid(rd_valid),
      .rd_ready(ang_ready),
      .rd_data (rd_data),
      .level   (level)
  );

endmodule
