// Two-port SRAM wrapper

module wf_sram_dp (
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
  output wire [WIDTH-1:0] rd_data;

`ifdef WF_ASIC
  localparam integer SRAM_SLICE_W = 32;
  localparam integer SRAM_SLICES = WIDTH / SRAM_SLICE_W;
  localparam [SRAM_SLICE_W-1:0] SRAM_NO_BITS = {SRAM_SLICE_W{1'b0}};

  // Write on port A and read on port B of 32-bit slices side by side
  generate
    if (DEPTH == 64 && ADDR_W == 6 && WIDTH % SRAM_SLICE_W == 0) begin : g_64
      genvar slice;
      for (slice = 0; slice < SRAM_SLICES; slice = slice + 1) begin : g_slice
        /* verilator lint_off PINCONNECTEMPTY */
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk),
            .A_MEN (wr_en),
            .A_WEN (wr_en),
            .A_REN (1'b0),
            .A_ADDR(wr_addr),
            .A_DIN (wr_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .A_DLY (1'b1),
            .A_DOUT(),
            .B_CLK (clk),
            .B_MEN (rd_en),
            .B_WEN (1'b0),
            .B_REN (rd_en),
            .B_ADDR(rd_addr),
            .B_DIN (SRAM_NO_BITS),
            .B_DLY (1'b1),
            .B_DOUT(rd_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W])
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end else begin : g_no_macro
      // Stop elaboration with a missing module, since no macro has this shape
      wf_sram_dp_shape_not_supported u_missing ();
    end
  endgenerate
`else
  wf_sram_dp_model #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) u_model (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );
`endif

endmodule
