// Weight scratchpad bank

module wf_spad_wgt_bank (
    clk,
    rst_n,
    bank_sleep,
    opf_rd_en,
    opf_rd_addr,
    bank_rd_data,
    dma_wr_valid,
    dma_wr_addr,
    dma_wr_data,
    bank_dma_wr_ready,
    bank_dma_wr_done
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WQ_W = SPAD_WGT_AW + SPAD_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire bank_sleep;
  input wire opf_rd_en;
  input wire [SPAD_WGT_AW-1:0] opf_rd_addr;
  output reg [SPAD_WORD_W-1:0] bank_rd_data;
  input wire dma_wr_valid;
  input wire [SPAD_WGT_AW-1:0] dma_wr_addr;
  input wire [SPAD_WORD_W-1:0] dma_wr_data;
  output wire bank_dma_wr_ready;
  output reg bank_dma_wr_done;

  wire                           dma_q_valid;
  wire [               WQ_W-1:0] dma_q_data;
  wire                           dma_go;
  wire                           macro_men;
  wire                           macro_clk;
  wire [        SPAD_WGT_AW-1:0] macro_addr;
  wire [        SPAD_WORD_W-1:0] macro_dout;
  reg                            opf_rd_s1;

  // The queue level is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(SPAD_WQ_DEPTH):0] dma_q_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue DMA writes
  wf_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(SPAD_WQ_DEPTH)
  ) u_dma_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(dma_wr_valid),
      .wr_ready(bank_dma_wr_ready),
      .wr_data ({dma_wr_addr, dma_wr_data}),
      .rd_valid(dma_q_valid),
      .rd_ready(dma_go),
      .rd_data (dma_q_data),
      .level   (dma_q_level)
  );

  // Let a write through when operand fetch leaves the cycle free
  assign dma_go = !opf_rd_en && dma_q_valid && !bank_sleep;
  assign macro_men = (opf_rd_en || dma_go) && !bank_sleep;
  assign macro_addr = (opf_rd_en ? opf_rd_addr : dma_q_data[WQ_W-1:SPAD_WORD_W]) &
      {SPAD_WGT_AW{macro_men}};

  wf_clk_gate u_gate (
      .clk    (clk),
      .en     (!bank_sleep),
      .test_en(1'b0),
      .gclk   (macro_clk)
  );

  wf_sram_sp #(
      .DEPTH (SPAD_WGT_DEPTH),
      .ADDR_W(SPAD_WGT_AW)
  ) u_macro (
      .clk (macro_clk),
      .men (macro_men),
      .wen (dma_go),
      .ren (macro_men && opf_rd_en),
      .addr(macro_addr),
      .din (dma_q_data[SPAD_WORD_W-1:0] & {SPAD_WORD_W{dma_go}}),
      .dout(macro_dout)
  );

  // Remember the read and pulse write done one cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opf_rd_s1        <= 1'b0;
      bank_dma_wr_done <= 1'b0;
    end else begin
      opf_rd_s1        <= opf_rd_en;
      bank_dma_wr_done <= dma_go;
    end
  end

  // Register read data straight from the macro
  always @(posedge clk) begin
    if (opf_rd_s1) bank_rd_data <= macro_dout;
  end

endmodule
