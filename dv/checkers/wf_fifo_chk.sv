// FIFO checker

module wf_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   clr,
    input wire                   wr_valid,
    input wire                   wr_ready,
    input wire [WIDTH-1:0]       wr_data,
    input wire                   rd_valid,
    input wire                   rd_ready,
    input wire [WIDTH-1:0]       rd_data,
    input wire [$clog2(DEPTH):0] level
);

  // Mirror the contents
  logic [WIDTH-1:0] chk_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || clr) begin
      chk_queue.delete();
    end else begin
      if (rd_valid && rd_ready) void'(chk_queue.pop_front());
      if (wr_valid && wr_ready) chk_queue.push_back(wr_data);
    end
  end

  // Occupancy
  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
  a_level_mirror : assert property (@(posedge clk) disable iff (!rst_n || clr)
      level == chk_queue.size());
  a_rd_valid : assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (level != 0));
  a_wr_ready : assert property (@(posedge clk) disable iff (!rst_n) wr_ready == (level != DEPTH));

  // Order and integrity
  a_head : assert property (@(posedge clk) disable iff (!rst_n || clr)
      rd_valid |-> rd_data == chk_queue[0]);

endmodule

bind wf_fifo wf_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wf_fifo_chk (.*);
