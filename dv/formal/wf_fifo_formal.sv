// FIFO proof harness

module wf_fifo_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       clr,
    input wire       wr_valid,
    input wire [3:0] wr_data,
    input wire       rd_ready,
    input wire       track_en
);

  wire       wr_ready;
  wire       rd_valid;
  wire [3:0] rd_data;
  wire [2:0] level;

  // Start in reset
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  always @(*) if (formal_init) assume (!rst_n);

  wf_fifo #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .level   (level)
  );

  wf_fifo_props #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_props (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .wr_valid (wr_valid),
      .wr_ready (wr_ready),
      .wr_data  (wr_data),
      .rd_valid (rd_valid),
      .rd_ready (rd_ready),
      .rd_data  (rd_data),
      .level    (level),
      .track_en (track_en)
  );

  // Tie the followed word to its storage entry for induction
  wire [2:0] formal_track_ptr = u_fifo.fifo_rd_ptr + (u_props.props_track_seq - u_props.props_popped);
  always @(posedge clk) begin
    if (rst_n && !clr && u_props.props_tracking)
      assert (u_fifo.fifo_mem[formal_track_ptr[1:0]] == u_props.props_track_data);
  end

endmodule
