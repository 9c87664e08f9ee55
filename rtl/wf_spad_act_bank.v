// Activation scratchpad bank

module wf_spad_act_bank (
    clk,
    rst_n,
    bank_sleep,
    opf_rd_en,
    opf_rd_addr,
    bank_rd_data,
    post_wr_valid,
    post_wr_addr,
    post_wr_data,
    bank_post_wr_ready,
    bank_post_wr_done,
    dma_wr_valid,
    dma_wr_addr,
    dma_wr_data,
    bank_dma_wr_ready,
    bank_dma_wr_done,
    dma_rd_valid,
    dma_rd_addr,
    bank_dma_rd_ready,
    bank_dma_rd_data_valid,
    bank_dma_rd_data,
    dma_rd_pop
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // DMA reads held per bank, from acceptance until the word leaves
  parameter integer RD_DEPTH = 2;

  // The lower macro holds words 0 to 511, the upper one words 512 to 767
  localparam integer BANK_MACROS = 2;
  localparam integer LOW_DEPTH = 512;
  localparam integer LOW_AW = 9;
  localparam integer HIGH_DEPTH = 256;
  localparam integer HIGH_AW = 8;
  localparam integer WQ_W = SPAD_ACT_AW + SPAD_WORD_W;
  localparam integer RD_CNT_W = $clog2(RD_DEPTH) + 1;
  localparam [RD_CNT_W-1:0] RD_FULL = RD_DEPTH[RD_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [BANK_MACROS-1:0] bank_sleep;
  input wire opf_rd_en;
  input wire [SPAD_ACT_AW-1:0] opf_rd_addr;
  output reg [SPAD_WORD_W-1:0] bank_rd_data;
  input wire post_wr_valid;
  input wire [SPAD_ACT_AW-1:0] post_wr_addr;
  input wire [SPAD_WORD_W-1:0] post_wr_data;
  output wire bank_post_wr_ready;
  output reg bank_post_wr_done;
  input wire dma_wr_valid;
  input wire [SPAD_ACT_AW-1:0] dma_wr_addr;
  input wire [SPAD_WORD_W-1:0] dma_wr_data;
  output wire bank_dma_wr_ready;
  output reg bank_dma_wr_done;
  input wire dma_rd_valid;
  input wire [SPAD_ACT_AW-1:0] dma_rd_addr;
  output wire bank_dma_rd_ready;
  output wire bank_dma_rd_data_valid;
  output wire [SPAD_WORD_W-1:0] bank_dma_rd_data;
  input wire dma_rd_pop;

  wire                           post_q_valid;
  wire [               WQ_W-1:0] post_q_data;
  wire                           dma_q_valid;
  wire [               WQ_W-1:0] dma_q_data;
  wire                           rd_q_valid;
  wire [        SPAD_ACT_AW-1:0] rd_q_addr;

  // Queue levels and ready flags are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(SPAD_WQ_DEPTH):0] post_q_level;
  wire [$clog2(SPAD_WQ_DEPTH):0] dma_q_level;
  wire [           RD_CNT_W-1:0] rd_q_level;
  wire [           RD_CNT_W-1:0] rd_data_level;
  wire                           rd_q_ready;
  wire                           rd_data_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [           RD_CNT_W-1:0] rd_count;
  wire [        BANK_MACROS-1:0] macro_awake;
  wire                           post_go;
  wire                           dma_go;
  wire                           rd_go;
  wire                           bank_write;
  wire                           bank_read;
  reg  [        SPAD_ACT_AW-1:0] bank_addr;
  reg  [        SPAD_WORD_W-1:0] bank_din;
  wire                           bank_high;
  wire [        BANK_MACROS-1:0] macro_men;
  wire [        BANK_MACROS-1:0] macro_clk;
  wire [        SPAD_WORD_W-1:0] low_dout;
  wire [        SPAD_WORD_W-1:0] high_dout;
  wire [        SPAD_WORD_W-1:0] bank_dout;
  reg                            opf_rd_s1;
  reg                            dma_rd_s1;
  reg                            high_s1;

  // Queue writes and DMA reads
  wf_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(SPAD_WQ_DEPTH)
  ) u_post_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(post_wr_valid),
      .wr_ready(bank_post_wr_ready),
      .wr_data ({post_wr_addr, post_wr_data}),
      .rd_valid(post_q_valid),
      .rd_ready(post_go),
      .rd_data (post_q_data),
      .level   (post_q_level)
  );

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

  wf_fifo #(
      .WIDTH(SPAD_ACT_AW),
      .DEPTH(RD_DEPTH)
  ) u_rd_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(dma_rd_valid),
      .wr_ready(rd_q_ready),
      .wr_data (dma_rd_addr),
      .rd_valid(rd_q_valid),
      .rd_ready(rd_go),
      .rd_data (rd_q_addr),
      .level   (rd_q_level)
  );

  // Count DMA reads in flight so the return buffer never overflows
  assign bank_dma_rd_ready = (rd_count != RD_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count <= {RD_CNT_W{1'b0}};
    end else begin
      rd_count <= rd_count + {{(RD_CNT_W - 1) {1'b0}}, dma_rd_valid} -
          {{(RD_CNT_W - 1) {1'b0}}, dma_rd_pop};
    end
  end

  // Grant one access: operand fetch, post write, DMA write, DMA read.
  // A queued access to a sleeping macro waits for the wake instead of being dropped.
  assign macro_awake = ~bank_sleep;
  assign post_go = !opf_rd_en && post_q_valid && macro_awake[post_q_data[SPAD_WORD_W+LOW_AW]];
  assign dma_go = !opf_rd_en && !post_go && dma_q_valid &&
      macro_awake[dma_q_data[SPAD_WORD_W+LOW_AW]];
  assign rd_go = !opf_rd_en && !post_go && !dma_go && rd_q_valid && macro_awake[rd_q_addr[LOW_AW]];
  assign bank_write = post_go || dma_go;
  assign bank_read = opf_rd_en || rd_go;

  always @(*) begin
    bank_addr = rd_q_addr;
    bank_din  = dma_q_data[SPAD_WORD_W-1:0];
    if (opf_rd_en) bank_addr = opf_rd_addr;
    else if (post_go) bank_addr = post_q_data[WQ_W-1:SPAD_WORD_W];
    else if (dma_go) bank_addr = dma_q_data[WQ_W-1:SPAD_WORD_W];
    if (post_go) bank_din = post_q_data[SPAD_WORD_W-1:0];
  end

  // Enable only the addressed, awake macro and hold the inputs of the other at zero
  assign bank_high = bank_addr[LOW_AW];
  assign macro_men[0] = (bank_write || bank_read) && !bank_high && macro_awake[0];
  assign macro_men[1] = (bank_write || bank_read) && bank_high && macro_awake[1];

  // Gate the clock of a sleeping macro
  genvar macro;
  generate
    for (macro = 0; macro < BANK_MACROS; macro = macro + 1) begin : g_gate
      wf_clk_gate u_gate (
          .clk    (clk),
          .en     (macro_awake[macro]),
          .test_en(1'b0),
          .gclk   (macro_clk[macro])
      );
    end
  endgenerate

  wf_sram_sp #(
      .DEPTH (LOW_DEPTH),
      .ADDR_W(LOW_AW)
  ) u_low (
      .clk (macro_clk[0]),
      .men (macro_men[0]),
      .wen (macro_men[0] && bank_write),
      .ren (macro_men[0] && bank_read),
      .addr(bank_addr[LOW_AW-1:0] & {LOW_AW{macro_men[0]}}),
      .din (bank_din & {SPAD_WORD_W{macro_men[0] && bank_write}}),
      .dout(low_dout)
  );

  wf_sram_sp #(
      .DEPTH (HIGH_DEPTH),
      .ADDR_W(HIGH_AW)
  ) u_high (
      .clk (macro_clk[1]),
      .men (macro_men[1]),
      .wen (macro_men[1] && bank_write),
      .ren (macro_men[1] && bank_read),
      .addr(bank_addr[HIGH_AW-1:0] & {HIGH_AW{macro_men[1]}}),
      .din (bank_din & {SPAD_WORD_W{macro_men[1] && bank_write}}),
      .dout(high_dout)
  );

  // Remember which read is in the macro and pulse write done one cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opf_rd_s1         <= 1'b0;
      dma_rd_s1         <= 1'b0;
      high_s1           <= 1'b0;
      bank_post_wr_done <= 1'b0;
      bank_dma_wr_done  <= 1'b0;
    end else begin
      opf_rd_s1         <= opf_rd_en;
      dma_rd_s1         <= rd_go;
      high_s1           <= bank_high;
      bank_post_wr_done <= post_go;
      bank_dma_wr_done  <= dma_go;
    end
  end

  // Register read data straight after the macro select
  assign bank_dout = high_s1 ? high_dout : low_dout;

  always @(posedge clk) begin
    if (opf_rd_s1) bank_rd_data <= bank_dout;
  end

  wf_fifo #(
      .WIDTH(SPAD_WORD_W),
      .DEPTH(RD_DEPTH)
  ) u_rd_data (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(dma_rd_s1),
      .wr_ready(rd_data_ready),
      .wr_data (bank_dout),
      .rd_valid(bank_dma_rd_data_valid),
      .rd_ready(dma_rd_pop),
      .rd_data (bank_dma_rd_data),
      .level   (rd_data_level)
  );

endmodule
