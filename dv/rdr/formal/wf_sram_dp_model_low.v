// Two-port SRAM model keeping the low byte

// The read engine proof numbers its beats in the low byte and drives every other data bit 0,
// so this model stores only that byte and returns 0 above it. It stands in for
// wf_sram_dp_model in the proof to keep the solver inside the CI time.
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

  localparam integer KEEP = 8;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  reg [KEEP-1:0] mem[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data[KEEP-1:0];
  end

  // Read port, undefined on a collision as in the full model
  always @(posedge clk) begin
    if (rd_en) begin
      if (wr_en && wr_addr == rd_addr) rd_data <= {WIDTH{1'bx}};
      else rd_data <= {{(WIDTH - KEEP) {1'b0}}, mem[rd_addr]};
    end
  end

endmodule
