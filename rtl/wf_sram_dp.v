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
  // Slice width of the macro family for this depth
  localparam [0:0] SRAM_NARROW = (DEPTH == 512) || (DEPTH == 256 && WIDTH <= 16);
  localparam integer SRAM_SLICE_W = SRAM_NARROW ? 16 : 32;
  localparam integer SRAM_SLICES = (WIDTH + SRAM_SLICE_W - 1) / SRAM_SLICE_W;
  localparam integer SRAM_PAD_W = SRAM_SLICES * SRAM_SLICE_W - WIDTH;
  localparam [SRAM_SLICE_W-1:0] SRAM_ALL_BITS = {SRAM_SLICE_W{1'b1}};
  localparam [SRAM_SLICE_W-1:0] SRAM_NO_BITS = {SRAM_SLICE_W{1'b0}};
  localparam [ADDR_W-1:0] SRAM_NO_ADDR = {ADDR_W{1'b0}};

  // Pad the word with zeros to whole slices
  wire [SRAM_SLICES*SRAM_SLICE_W-1:0] slice_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRAM_SLICES*SRAM_SLICE_W-1:0] slice_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slice_wr_data[WIDTH-1:0] = wr_data;
  assign rd_data = slice_rd_data[WIDTH-1:0];

  generate
    if (SRAM_PAD_W > 0) begin : g_pad
      assign slice_wr_data[SRAM_SLICES*SRAM_SLICE_W-1:WIDTH] = {SRAM_PAD_W{1'b0}};
    end
  endgenerate

  // Write on port A and read on port B of macro slices side by side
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
            .A_DIN (slice_wr_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .A_DLY (1'b1),
            .A_DOUT(),
            .B_CLK (clk),
            .B_MEN (rd_en),
            .B_WEN (1'b0),
            .B_REN (rd_en),
            .B_ADDR(rd_addr),
            .B_DIN (SRAM_NO_BITS),
            .B_DLY (1'b1),
            .B_DOUT(slice_rd_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W])
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end else if (DEPTH == 256 && SRAM_SLICE_W == 32) begin : g_256x32
      genvar slice;
      for (slice = 0; slice < SRAM_SLICES; slice = slice + 1) begin : g_slice
        /* verilator lint_off PINCONNECTEMPTY */
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (wr_addr),
            .A_DIN      (slice_wr_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       (SRAM_ALL_BITS),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR(SRAM_NO_ADDR),
            .A_BIST_DIN (SRAM_NO_BITS),
            .A_BIST_BM  (SRAM_NO_BITS),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (rd_addr),
            .B_DIN      (SRAM_NO_BITS),
            .B_DLY      (1'b1),
            .B_DOUT     (slice_rd_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .B_BM       (SRAM_NO_BITS),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR(SRAM_NO_ADDR),
            .B_BIST_DIN (SRAM_NO_BITS),
            .B_BIST_BM  (SRAM_NO_BITS)
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end else if (DEPTH == 256 && SRAM_SLICE_W == 16) begin : g_256x16
      genvar slice;
      for (slice = 0; slice < SRAM_SLICES; slice = slice + 1) begin : g_slice
        /* verilator lint_off PINCONNECTEMPTY */
        RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (wr_addr),
            .A_DIN      (slice_wr_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       (SRAM_ALL_BITS),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR(SRAM_NO_ADDR),
            .A_BIST_DIN (SRAM_NO_BITS),
            .A_BIST_BM  (SRAM_NO_BITS),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (rd_addr),
            .B_DIN      (SRAM_NO_BITS),
            .B_DLY      (1'b1),
            .B_DOUT     (slice_rd_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .B_BM       (SRAM_NO_BITS),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR(SRAM_NO_ADDR),
            .B_BIST_DIN (SRAM_NO_BITS),
            .B_BIST_BM  (SRAM_NO_BITS)
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end else if (DEPTH == 512 && SRAM_SLICE_W == 16) begin : g_512x16
      genvar slice;
      for (slice = 0; slice < SRAM_SLICES; slice = slice + 1) begin : g_slice
        /* verilator lint_off PINCONNECTEMPTY */
        RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (wr_addr),
            .A_DIN      (slice_wr_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       (SRAM_ALL_BITS),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR(SRAM_NO_ADDR),
            .A_BIST_DIN (SRAM_NO_BITS),
            .A_BIST_BM  (SRAM_NO_BITS),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (rd_addr),
            .B_DIN      (SRAM_NO_BITS),
            .B_DLY      (1'b1),
            .B_DOUT     (slice_rd_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .B_BM       (SRAM_NO_BITS),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR(SRAM_NO_ADDR),
            .B_BIST_DIN (SRAM_NO_BITS),
            .B_BIST_BM  (SRAM_NO_BITS)
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end else if (DEPTH == 1024 && SRAM_SLICE_W == 32) begin : g_1024x32
      genvar slice;
      for (slice = 0; slice < SRAM_SLICES; slice = slice + 1) begin : g_slice
        /* verilator lint_off PINCONNECTEMPTY */
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (wr_addr),
            .A_DIN      (slice_wr_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       (SRAM_ALL_BITS),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR(SRAM_NO_ADDR),
            .A_BIST_DIN (SRAM_NO_BITS),
            .A_BIST_BM  (SRAM_NO_BITS),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (rd_addr),
            .B_DIN      (SRAM_NO_BITS),
            .B_DLY      (1'b1),
            .B_DOUT     (slice_rd_data[slice*SRAM_SLICE_W+:SRAM_SLICE_W]),
            .B_BM       (SRAM_NO_BITS),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR(SRAM_NO_ADDR),
            .B_BIST_DIN (SRAM_NO_BITS),
            .B_BIST_BM  (SRAM_NO_BITS)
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
