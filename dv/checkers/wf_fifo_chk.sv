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

// SRAM FIFO checker

module wf_sram_fifo_chk #(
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

  // The head may lag the level by the SRAM read, never longer
  localparam int HEAD_LAG_MAX = 3;

  // Mirror the contents
  logic [WIDTH-1:0] chk_queue[$];
  int chk_lag;
  logic chk_popped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || clr) begin
      chk_queue.delete();
      chk_lag <= 0;
      chk_popped <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) void'(chk_queue.pop_front());
      if (wr_valid && wr_ready) chk_queue.push_back(wr_data);
      chk_lag <= (level != 0 && !rd_valid) ? chk_lag + 1 : 0;
      chk_popped <= rd_valid && rd_ready;
    end
  end

  // Occupancy
  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
  a_level_mirror : assert property (@(posedge clk) disable iff (!rst_n || clr)
      level == chk_queue.size());
  a_rd_valid : assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (level != 0));
  a_wr_ready : assert property (@(posedge clk) disable iff (!rst_n) wr_ready == (level != DEPTH));

  // Latency: a push into an empty queue is at the head next cycle, a waiting head
  // arrives within the read latency, and a stream of pops sees no gap
  a_bypass : assert property (@(posedge clk) disable iff (!rst_n || clr)
      (wr_valid && wr_ready && level == 0) |=> rd_valid);
  a_lag : assert property (@(posedge clk) disable iff (!rst_n || clr) chk_lag <= HEAD_LAG_MAX);
  a_stream : assert property (@(posedge clk) disable iff (!rst_n || clr)
      (chk_popped && level != 0) |-> rd_valid);

  // Order and integrity
  a_head : assert property (@(posedge clk) disable iff (!rst_n || clr)
      rd_valid |-> rd_data == chk_queue[0]);

endmodule

bind wf_sram_fifo wf_sram_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wf_sram_fifo_chk (.*);
