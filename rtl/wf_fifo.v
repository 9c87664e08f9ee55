// Synchronous FIFO

module wf_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output wire [$clog2(DEPTH):0] level
);

  // DEPTH must be a power of two and at least 2
  localparam integer PTR_W = $clog2(DEPTH);
  localparam [PTR_W:0] FULL_LEVEL = DEPTH[PTR_W:0];

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W:0]   fifo_wr_ptr;
  reg [PTR_W:0]   fifo_rd_ptr;

  wire fifo_push = wr_valid && wr_ready;
  wire fifo_pop  = rd_valid && rd_ready;

  assign level    = fifo_wr_ptr - fifo_rd_ptr;
  assign wr_ready = (level != FULL_LEVEL);
  assign rd_valid = (fifo_wr_ptr != fifo_rd_ptr);
  assign rd_data  = fifo_mem[fifo_rd_ptr[PTR_W-1:0]];

  // Advance pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {(PTR_W + 1) {1'b0}};
      fifo_rd_ptr <= {(PTR_W + 1) {1'b0}};
    end else if (clr) begin
      fifo_wr_ptr <= {(PTR_W + 1) {1'b0}};
      fifo_rd_ptr <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      if (fifo_pop) fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
    end
  end

  // Store data; storage needs no reset because rd_valid guards it
  always @(posedge clk) begin
    if (fifo_push) fifo_mem[fifo_wr_ptr[PTR_W-1:0]] <= wr_data;
  end

endmodule
