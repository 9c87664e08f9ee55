// Single-port SRAM model

module wf_sram_model (
    clk,
    men,
    wen,
    ren,
    addr,
    din,
    dout
);

  parameter integer DEPTH = 512;
  parameter integer ADDR_W = 9;
  parameter integer WIDTH = 64;

  input wire clk;
  input wire men;
  input wire wen;
  input wire ren;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] din;
  output reg [WIDTH-1:0] dout;

  localparam integer INDEX_W = 32;

  reg  [  WIDTH-1:0] mem                                              [0:DEPTH-1];
  wire [INDEX_W-1:0] addr_index = {{(INDEX_W - ADDR_W) {1'b0}}, addr};

  // Write, or read into the output latch. A write leaves the output undefined.
  always @(posedge clk) begin
    if (men) begin
      if (wen && ren) $error("%m: write and read in the same cycle at address %0d", addr);
      if (addr_index >= DEPTH) $error("%m: address %0d beyond depth %0d", addr, DEPTH);
      if (wen) begin
        mem[addr] <= din;
        dout <= {WIDTH{1'bx}};
      end else if (ren) begin
        dout <= mem[addr];
      end
    end
  end

endmodule
