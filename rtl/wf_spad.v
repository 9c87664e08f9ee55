// Scratchpad

module wf_spad (
    clk,
    rst_n,
    opf_act_rd_en,
    opf_act_rd_addr,
    spad_act_rd_data,
    opf_wgt_rd_en,
    opf_wgt_rd_addr,
    spad_wgt_rd_data,
    post_wr_valid,
    post_wr_addr,
    post_wr_data,
    spad_post_wr_ready,
    spad_post_wr_done,
    dma_act_wr_valid,
    dma_act_wr_bank,
    dma_act_wr_addr,
    dma_act_wr_data,
    spad_dma_act_wr_ready,
    spad_dma_act_wr_done,
    dma_wgt_wr_valid,
    dma_wgt_wr_bank,
    dma_wgt_wr_addr,
    dma_wgt_wr_data,
    spad_dma_wgt_wr_ready,
    spad_dma_wgt_wr_done,
    dma_act_rd_valid,
    dma_act_rd_bank,
    dma_act_rd_addr,
    spad_dma_rd_ready,
    spad_dma_rd_data_valid,
    spad_dma_rd_data,
    pwr_act_sleep,
    pwr_wgt_sleep
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACT_MACROS = 2;
  localparam integer ACT_BANK_W = $clog2(SPAD_ACT_BANKS);
  localparam integer WGT_BANK_W = $clog2(SPAD_WGT_BANKS);

  // DMA reads held per bank and in flight overall
  localparam integer RD_BANK_DEPTH = 2;
  localparam integer RD_ORDER_DEPTH = 8;

  input wire clk;
  input wire rst_n;
  input wire [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  input wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr;
  output wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] spad_act_rd_data;
  input wire [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  input wire [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr;
  output wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] spad_wgt_rd_data;
  input wire [SPAD_ACT_BANKS-1:0] post_wr_valid;
  input wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] post_wr_addr;
  input wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] post_wr_data;
  output wire [SPAD_ACT_BANKS-1:0] spad_post_wr_ready;
  output wire [SPAD_ACT_BANKS-1:0] spad_post_wr_done;
  input wire dma_act_wr_valid;
  input wire [ACT_BANK_W-1:0] dma_act_wr_bank;
  input wire [SPAD_ACT_AW-1:0] dma_act_wr_addr;
  input wire [SPAD_WORD_W-1:0] dma_act_wr_data;
  output wire spad_dma_act_wr_ready;
  output wire [SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  input wire dma_wgt_wr_valid;
  input wire [WGT_BANK_W-1:0] dma_wgt_wr_bank;
  input wire [SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  input wire [SPAD_WORD_W-1:0] dma_wgt_wr_data;
  output wire spad_dma_wgt_wr_ready;
  output wire [SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  input wire dma_act_rd_valid;
  input wire [ACT_BANK_W-1:0] dma_act_rd_bank;
  input wire [SPAD_ACT_AW-1:0] dma_act_rd_addr;
  output wire spad_dma_rd_ready;
  output wire spad_dma_rd_data_valid;
  output wire [SPAD_WORD_W-1:0] spad_dma_rd_data;
  input wire [SPAD_ACT_BANKS*ACT_MACROS-1:0] pwr_act_sleep;
  input wire [SPAD_WGT_BANKS-1:0] pwr_wgt_sleep;

  wire [            SPAD_ACT_BANKS-1:0] act_dma_wr_ready;
  wire [            SPAD_WGT_BANKS-1:0] wgt_dma_wr_ready;
  wire [            SPAD_ACT_BANKS-1:0] act_rd_ready;
  wire [            SPAD_ACT_BANKS-1:0] act_rd_push;
  wire [            SPAD_ACT_BANKS-1:0] act_rd_data_valid;
  wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] act_rd_data;
  wire [            SPAD_ACT_BANKS-1:0] act_rd_pop;
  wire                                  order_ready;
  wire                                  order_valid;
  wire [                ACT_BANK_W-1:0] order_bank;
  wire                                  rd_accept;

  // The order level is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      $clog2(RD_ORDER_DEPTH):0] order_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Route the single DMA write ports to the addressed bank queue
  assign spad_dma_act_wr_ready = act_dma_wr_ready[dma_act_wr_bank];
  assign spad_dma_wgt_wr_ready = wgt_dma_wr_ready[dma_wgt_wr_bank];

  // Accept a DMA read when its bank has room and record the bank for in-order return
  assign spad_dma_rd_ready = order_ready && act_rd_ready[dma_act_rd_bank];
  assign rd_accept = dma_act_rd_valid && spad_dma_rd_ready;

  wf_fifo #(
      .WIDTH(ACT_BANK_W),
      .DEPTH(RD_ORDER_DEPTH)
  ) u_rd_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(rd_accept),
      .wr_ready(order_ready),
      .wr_data (dma_act_rd_bank),
      .rd_valid(order_valid),
      .rd_ready(spad_dma_rd_data_valid),
      .rd_data (order_bank),
      .level   (order_level)
  );

  // Return the oldest word as soon as its bank has it
  assign spad_dma_rd_data_valid = order_valid && act_rd_data_valid[order_bank];
  assign spad_dma_rd_data = act_rd_data[order_bank*SPAD_WORD_W+:SPAD_WORD_W];

  genvar bank;
  generate
    for (bank = 0; bank < SPAD_ACT_BANKS; bank = bank + 1) begin : g_act
      assign act_rd_push[bank] = rd_accept && (dma_act_rd_bank == bank);
      assign act_rd_pop[bank]  = spad_dma_rd_data_valid && (order_bank == bank);

      wf_spad_act_bank #(
          .RD_DEPTH(RD_BANK_DEPTH)
      ) u_bank (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .bank_sleep            (pwr_act_sleep[bank*ACT_MACROS+:ACT_MACROS]),
          .opf_rd_en             (opf_act_rd_en[bank]),
          .opf_rd_addr           (opf_act_rd_addr[bank*SPAD_ACT_AW+:SPAD_ACT_AW]),
          .bank_rd_data          (spad_act_rd_data[bank*SPAD_WORD_W+:SPAD_WORD_W]),
          .post_wr_valid         (post_wr_valid[bank]),
          .post_wr_addr          (post_wr_addr[bank*SPAD_ACT_AW+:SPAD_ACT_AW]),
          .post_wr_data          (post_wr_data[bank*SPAD_WORD_W+:SPAD_WORD_W]),
          .bank_post_wr_ready    (spad_post_wr_ready[bank]),
          .bank_post_wr_done     (spad_post_wr_done[bank]),
          .dma_wr_valid          (dma_act_wr_valid && (dma_act_wr_bank == bank)),
          .dma_wr_addr           (dma_act_wr_addr),
          .dma_wr_data           (dma_act_wr_data),
          .bank_dma_wr_ready     (act_dma_wr_ready[bank]),
          .bank_dma_wr_done      (spad_dma_act_wr_done[bank]),
          .dma_rd_valid          (act_rd_push[bank]),
          .dma_rd_addr           (dma_act_rd_addr),
          .bank_dma_rd_ready     (act_rd_ready[bank]),
          .bank_dma_rd_data_valid(act_rd_data_valid[bank]),
          .bank_dma_rd_data      (act_rd_data[bank*SPAD_WORD_W+:SPAD_WORD_W]),
          .dma_rd_pop            (act_rd_pop[bank])
      );
    end

    for (bank = 0; bank < SPAD_WGT_BANKS; bank = bank + 1) begin : g_wgt
      wf_spad_wgt_bank u_bank (
          .clk              (clk),
          .rst_n            (rst_n),
          .bank_sleep       (pwr_wgt_sleep[bank]),
          .opf_rd_en        (opf_wgt_rd_en[bank]),
          .opf_rd_addr      (opf_wgt_rd_addr[bank*SPAD_WGT_AW+:SPAD_WGT_AW]),
          .bank_rd_data     (spad_wgt_rd_data[bank*SPAD_WORD_W+:SPAD_WORD_W]),
          .dma_wr_valid     (dma_wgt_wr_valid && (dma_wgt_wr_bank == bank)),
          .dma_wr_addr      (dma_wgt_wr_addr),
          .dma_wr_data      (dma_wgt_wr_data),
          .bank_dma_wr_ready(wgt_dma_wr_ready[bank]),
          .bank_dma_wr_done (spad_dma_wgt_wr_done[bank])
      );
    end
  endgenerate

endmodule
