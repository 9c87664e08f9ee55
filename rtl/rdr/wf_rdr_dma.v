// Radar DMA

module wf_rdr_dma (
    clk,
    rst_n,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    awlock,
    awcache,
    awprot,
    awvalid,
    awready,
    wdata,
    wstrb,
    wlast,
    wvalid,
    wready,
    bid,
    bresp,
    bvalid,
    bready,
    arid,
    araddr,
    arlen,
    arsize,
    arburst,
    arlock,
    arcache,
    arprot,
    arvalid,
    arready,
    rid,
    rdata,
    rresp,
    rlast,
    rvalid,
    rready,
    seq_clear,
    seq_dma_flush,
    seq_rd_valid,
    dma_rd_ready,
    seq_rd_addr,
    seq_rd_beats,
    seq_rd_dest,
    dma_rd_data_valid,
    dma_rd_data,
    dma_rd_data_dest,
    dma_rd_data_last,
    seq_rd_data_ready,
    win_rd_data_ready,
    dma_rd_err,
    dma_rd_err_dest,
    pow_wr_valid,
    dma_pow_wr_ready,
    pow_wr_addr,
    pow_wr_beats,
    pow_wdata_valid,
    dma_pow_wdata_ready,
    pow_wdata,
    ang_wr_valid,
    dma_ang_wr_ready,
    ang_wr_addr,
    ang_wdata,
    seq_wr_valid,
    dma_seq_wr_ready,
    seq_wr_addr,
    seq_wdata_valid,
    dma_seq_wdata_ready,
    seq_wdata,
    dma_wr_idle,
    dma_wr_err,
    dma_idle,
    dma_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  output wire [RDR_AXI_ID_W-1:0] awid;
  output wire [RDR_AXI_ADDR_W-1:0] awaddr;
  output wire [7:0] awlen;
  output wire [2:0] awsize;
  output wire [1:0] awburst;
  output wire awlock;
  output wire [3:0] awcache;
  output wire [2:0] awprot;
  output wire awvalid;
  input wire awready;
  output wire [RDR_AXI_DATA_W-1:0] wdata;
  output wire [RDR_AXI_DATA_W/8-1:0] wstrb;
  output wire wlast;
  output wire wvalid;
  input wire wready;
  // Responses carry ID 0 only, because every request uses it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDR_AXI_ID_W-1:0] bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] bresp;
  input wire bvalid;
  output wire bready;
  output wire [RDR_AXI_ID_W-1:0] arid;
  output wire [RDR_AXI_ADDR_W-1:0] araddr;
  output wire [7:0] arlen;
  output wire [2:0] arsize;
  output wire [1:0] arburst;
  output wire arlock;
  output wire [3:0] arcache;
  output wire [2:0] arprot;
  output wire arvalid;
  input wire arready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDR_AXI_ID_W-1:0] rid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RDR_AXI_DATA_W-1:0] rdata;
  input wire [1:0] rresp;
  input wire rlast;
  input wire rvalid;
  output wire rready;
  input wire seq_clear;
  input wire seq_dma_flush;
  input wire seq_rd_valid;
  output wire dma_rd_ready;
  input wire [RDR_AXI_ADDR_W-1:0] seq_rd_addr;
  input wire [RDR_CMD_BEATS_W-1:0] seq_rd_beats;
  input wire [1:0] seq_rd_dest;
  output wire dma_rd_data_valid;
  output wire [RDR_AXI_DATA_W-1:0] dma_rd_data;
  output wire [1:0] dma_rd_data_dest;
  output wire dma_rd_data_last;
  input wire seq_rd_data_ready;
  input wire win_rd_data_ready;
  output wire dma_rd_err;
  output wire [1:0] dma_rd_err_dest;
  input wire pow_wr_valid;
  output wire dma_pow_wr_ready;
  input wire [RDR_AXI_ADDR_W-1:0] pow_wr_addr;
  input wire [RDR_CMD_BEATS_W-1:0] pow_wr_beats;
  input wire pow_wdata_valid;
  output wire dma_pow_wdata_ready;
  input wire [RDR_AXI_DATA_W-1:0] pow_wdata;
  input wire ang_wr_valid;
  output wire dma_ang_wr_ready;
  input wire [RDR_AXI_ADDR_W-1:0] ang_wr_addr;
  input wire [RDR_AXI_DATA_W-1:0] ang_wdata;
  input wire seq_wr_valid;
  output wire dma_seq_wr_ready;
  input wire [RDR_AXI_ADDR_W-1:0] seq_wr_addr;
  input wire seq_wdata_valid;
  output wire dma_seq_wdata_ready;
  input wire [RDR_AXI_DATA_W-1:0] seq_wdata;
  output wire dma_wr_idle;
  output wire dma_wr_err;
  output wire dma_idle;
  output wire dma_busy;

  localparam [2:0] AXI_SIZE_8 = 3'd3;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE_MODIFIABLE = 4'b0010;

  wire dma_rd_idle;

  // Fixed request fields
  assign awid    = {RDR_AXI_ID_W{1'b0}};
  assign awsize  = AXI_SIZE_8;
  assign awburst = AXI_BURST_INCR;
  assign awlock  = 1'b0;
  assign awcache = AXI_CACHE_MODIFIABLE;
  assign awprot  = 3'd0;
  assign wstrb   = {(RDR_AXI_DATA_W / 8) {1'b1}};
  assign arid    = {RDR_AXI_ID_W{1'b0}};
  assign arsize  = AXI_SIZE_8;
  assign arburst = AXI_BURST_INCR;
  assign arlock  = 1'b0;
  assign arcache = AXI_CACHE_MODIFIABLE;
  assign arprot  = 3'd0;

  // Read engine
  wf_rdr_dma_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_clear        (seq_clear),
      .seq_dma_flush    (seq_dma_flush),
      .seq_rd_valid     (seq_rd_valid),
      .dma_rd_ready     (dma_rd_ready),
      .seq_rd_addr      (seq_rd_addr),
      .seq_rd_beats     (seq_rd_beats),
      .seq_rd_dest      (seq_rd_dest),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data      (dma_rd_data),
      .dma_rd_data_dest (dma_rd_data_dest),
      .dma_rd_data_last (dma_rd_data_last),
      .seq_rd_data_ready(seq_rd_data_ready),
      .win_rd_data_ready(win_rd_data_ready),
      .dma_rd_err       (dma_rd_err),
      .dma_rd_err_dest  (dma_rd_err_dest),
      .dma_rd_idle      (dma_rd_idle),
      .araddr           (araddr),
      .arlen            (arlen),
      .arvalid          (arvalid),
      .arready          (arready),
      .rdata            (rdata),
      .rresp            (rresp),
      .rlast            (rlast),
      .rvalid           (rvalid),
      .rready           (rready)
  );

  // Write engine
  wf_rdr_dma_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clear          (seq_clear),
      .seq_dma_flush      (seq_dma_flush),
      .pow_wr_valid       (pow_wr_valid),
      .dma_pow_wr_ready   (dma_pow_wr_ready),
      .pow_wr_addr        (pow_wr_addr),
      .pow_wr_beats       (pow_wr_beats),
      .pow_wdata_valid    (pow_wdata_valid),
      .dma_pow_wdata_ready(dma_pow_wdata_ready),
      .pow_wdata          (pow_wdata),
      .ang_wr_valid       (ang_wr_valid),
      .dma_ang_wr_ready   (dma_ang_wr_ready),
      .ang_wr_addr        (ang_wr_addr),
      .ang_wdata          (ang_wdata),
      .seq_wr_valid       (seq_wr_valid),
      .dma_seq_wr_ready   (dma_seq_wr_ready),
      .seq_wr_addr        (seq_wr_addr),
      .seq_wdata_valid    (seq_wdata_valid),
      .dma_seq_wdata_ready(dma_seq_wdata_ready),
      .seq_wdata          (seq_wdata),
      .dma_wr_idle        (dma_wr_idle),
      .dma_wr_err         (dma_wr_err),
      .awaddr             (awaddr),
      .awlen              (awlen),
      .awvalid            (awvalid),
      .awready            (awready),
      .wdata              (wdata),
      .wlast              (wlast),
      .wvalid             (wvalid),
      .wready             (wready),
      .bresp              (bresp),
      .bvalid             (bvalid),
      .bready             (bready)
  );

  // Keep the clock running while work is held, offered or reported
  assign dma_idle = dma_rd_idle && dma_wr_idle;
  assign dma_busy = !dma_idle || seq_rd_valid || pow_wr_valid || ang_wr_valid || seq_wr_valid ||
      dma_rd_err || dma_wr_err;

endmodule
