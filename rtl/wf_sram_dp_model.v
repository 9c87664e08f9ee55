// Two-port SRAM model

module wf_sram_dp_model (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 64;
  parameter integer ADDR_W = 6;
  parameter integer WIDTH = 64;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  localparam integer INDEX_W = 32;

  reg  [  WIDTH-1:0] mem                                               [0:DEPTH-1];
  wire [INDEX_W-1:0] wr_index = {{(INDEX_W - ADDR_W) {1'b0}}, wr_addr};
  wire [INDEX_W-1:0] rd_index = {{(INDEX_W - ADDR_W) {1'b0}}, rd_addr};

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
`ifndef FORMAL
      if (wr_index >= DEPTH) $error("%m: write address %0d beyond depth %0d", wr_addr, DEPTH);
`endif
      mem[wr_addr] <= wr_data;
    end
  end

  // Read port. The macro has no collision logic, so a read of the word being written
  // returns undefined data.
  always @(posedge clk) begin
    if (rd_en) begin
`ifndef FORMAL
      if (rd_index >= DEPTH) $error("%m: read address %0d beyond depth %0d", rd_addr, DEPTH);
`endif
      if (wr_en && wr_addr == rd_addr) begin
`ifndef FORMAL
        $error("%m: read and write of address %0d in the same cycle", rd_addr);
`endif
        rd_data <= {WIDTH{1'bx}};
      end else begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
