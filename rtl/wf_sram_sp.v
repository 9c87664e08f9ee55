// Single-port SRAM wrapper

module wf_sram_sp (
    clk,
    men,
    wen,
    ren,
    addr,
    din,
    dout
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer DEPTH = 512;
  parameter integer ADDR_W = 9;
  parameter integer WIDTH = SPAD_WORD_W;

  input wire clk;
  input wire men;
  input wire wen;
  input wire ren;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] din;
  output wire [WIDTH-1:0] dout;

`ifdef WF_ASIC
  localparam [WIDTH-1:0] SRAM_ALL_BITS = {WIDTH{1'b1}};
  localparam [WIDTH-1:0] SRAM_NO_BITS = {WIDTH{1'b0}};
  localparam [ADDR_W-1:0] SRAM_NO_ADDR = {ADDR_W{1'b0}};

  // Pick the IHP macro by depth and width, with BIST tied off and every bit written
  generate
    if (DEPTH == 256 && WIDTH == 64) begin : g_256
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       (SRAM_ALL_BITS),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(SRAM_NO_ADDR),
          .A_BIST_DIN (SRAM_NO_BITS),
          .A_BIST_BM  (SRAM_NO_BITS)
      );
    end else begin : g_no_macro
      // Stop elaboration with a missing module, since no macro has this shape
      wf_sram_sp_shape_not_supported u_missing ();
    end
  endgenerate
`else
  wf_sram_model #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) u_model (
      .clk (clk),
      .men (men),
      .wen (wen),
      .ren (ren),
      .addr(addr),
      .din (din),
      .dout(dout)
  );
`endif

endmodule
