// DMA engine

module wf_dma (
    clk,
    rst_n,
    cmd_rd_valid,
    cmd_rd_cmd,
    dma_rd_ready,
    cmd_wr_valid,
    cmd_wr_cmd,
    dma_wr_ready,
    cmd_st_valid,
    cmd_st_cmd,
    dma_st_ready,
    dma_desc_valid,
    dma_desc_data,
    dma_rd_err,
    dma_rd_err_tag,
    dma_wr_done,
    dma_wr_done_err,
    dma_wr_done_tag,
    dma_wr_done_status,
    cmd_flush,
    cmd_clear,
    dma_idle,
    tok_act_use,
    tok_act_full,
    tok_out_rows,
    tok_wgt_full,
    dma_act_fill,
    dma_act_row,
    dma_act_release,
    dma_wgt_fill,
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
    rready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cmd_rd_valid;
  input wire [RCMD_W-1:0] cmd_rd_cmd;
  output wire dma_rd_ready;
  input wire cmd_wr_valid;
  input wire [WCMD_W-1:0] cmd_wr_cmd;
  output wire dma_wr_ready;
  input wire cmd_st_valid;
  input wire [WCMD_W-1:0] cmd_st_cmd;
  output wire dma_st_ready;
  output wire dma_desc_valid;
  output wire [4*AXI_DATA_W-1:0] dma_desc_data;
  output wire dma_rd_err;
  output wire [NPU_TAG_W-1:0] dma_rd_err_tag;
  output wire dma_wr_done;
  output wire dma_wr_done_err;
  output wire [NPU_TAG_W-1:0] dma_wr_done_tag;
  output wire dma_wr_done_status;
  input wire cmd_flush;
  input wire cmd_clear;
  output wire dma_idle;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  input wire [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  output wire [SPAD_ACT_SLOTS-1:0] dma_act_fill;
  output wire [SPAD_ACT_SLOTS-1:0] dma_act_row;
  output wire [SPAD_ACT_SLOTS-1:0] dma_act_release;
  output wire [SPAD_WGT_SLOTS-1:0] dma_wgt_fill;
  output wire dma_act_wr_valid;
  output wire [2:0] dma_act_wr_bank;
  output wire [SPAD_ACT_AW-1:0] dma_act_wr_addr;
  output wire [SPAD_WORD_W-1:0] dma_act_wr_data;
  input wire spad_dma_act_wr_ready;
  input wire [SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  output wire dma_wgt_wr_valid;
  output wire [1:0] dma_wgt_wr_bank;
  output wire [SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  output wire [SPAD_WORD_W-1:0] dma_wgt_wr_data;
  input wire spad_dma_wgt_wr_ready;
  input wire [SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  output wire dma_act_rd_valid;
  output wire [2:0] dma_act_rd_bank;
  output wire [SPAD_ACT_AW-1:0] dma_act_rd_addr;
  input wire spad_dma_rd_ready;
  input wire spad_dma_rd_data_valid;
  input wire [SPAD_WORD_W-1:0] spad_dma_rd_data;
  output wire [AXI_ID_W-1:0] awid;
  output wire [AXI_ADDR_W-1:0] awaddr;
  output wire [7:0] awlen;
  output wire [2:0] awsize;
  output wire [1:0] awburst;
  output wire awlock;
  output wire [3:0] awcache;
  output wire [2:0] awprot;
  output wire awvalid;
  input wire awready;
  output wire [AXI_DATA_W-1:0] wdata;
  output wire [AXI_STRB_W-1:0] wstrb;
  output wire wlast;
  output wire wvalid;
  input wire wready;
  input wire [AXI_ID_W-1:0] bid;
  input wire [1:0] bresp;
  input wire bvalid;
  output wire bready;
  output wire [AXI_ID_W-1:0] arid;
  output wire [AXI_ADDR_W-1:0] araddr;
  output wire [7:0] arlen;
  output wire [2:0] arsize;
  output wire [1:0] arburst;
  output wire arlock;
  output wire [3:0] arcache;
  output wire [2:0] arprot;
  output wire arvalid;
  input wire arready;
  input wire [AXI_ID_W-1:0] rid;
  input wire [AXI_DATA_W-1:0] rdata;
  input wire [1:0] rresp;
  input wire rlast;
  input wire rvalid;
  output wire rready;

  localparam [3:0] AXI_CACHE_MODIFIABLE = 4'b0010;

  // Fixed request attributes
  assign awid    = {AXI_ID_W{1'b0}};
  assign awsize  = AXI_SIZE_8B;
  assign awburst = AXI_BURST_INCR;
  assign awlock  = 1'b0;
  assign awcache = AXI_CACHE_MODIFIABLE;
  assign awprot  = 3'b000;
  assign wstrb   = {AXI_STRB_W{1'b1}};
  assign arid    = {AXI_ID_W{1'b0}};
  assign arsize  = AXI_SIZE_8B;
  assign arburst = AXI_BURST_INCR;
  assign arlock  = 1'b0;
  assign arcache = AXI_CACHE_MODIFIABLE;
  assign arprot  = 3'b000;

  // Ignore response IDs because both directions use the one fixed ID
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 dma_resp_id_unused = |{bid, rid};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [          7:0] dma_stores_done;
  wire                 dma_rd_idle;
  wire                 dma_wr_idle;

  // Error responses of this cycle, seen by both engines
  wire                 dma_rd_resp_err;
  wire [NPU_TAG_W-1:0] dma_rd_resp_tag;
  wire                 dma_wr_resp_err;
  wire [NPU_TAG_W-1:0] dma_wr_resp_tag;

  wf_dma_rd u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_rd_valid         (cmd_rd_valid),
      .cmd_rd_cmd           (cmd_rd_cmd),
      .dma_rd_ready         (dma_rd_ready),
      .dma_desc_valid       (dma_desc_valid),
      .dma_desc_data        (dma_desc_data),
      .dma_rd_err           (dma_rd_err),
      .dma_rd_err_tag       (dma_rd_err_tag),
      .dma_rd_resp_err      (dma_rd_resp_err),
      .dma_rd_resp_tag      (dma_rd_resp_tag),
      .dma_wr_resp_err      (dma_wr_resp_err),
      .dma_wr_resp_tag      (dma_wr_resp_tag),
      .cmd_flush            (cmd_flush),
      .cmd_clear            (cmd_clear),
      .dma_stores_done      (dma_stores_done),
      .dma_rd_idle          (dma_rd_idle),
      .tok_act_use          (tok_act_use),
      .tok_act_full         (tok_act_full),
      .tok_wgt_full         (tok_wgt_full),
      .dma_act_fill         (dma_act_fill),
      .dma_act_row          (dma_act_row),
      .dma_wgt_fill         (dma_wgt_fill),
      .dma_act_wr_valid     (dma_act_wr_valid),
      .dma_act_wr_bank      (dma_act_wr_bank),
      .dma_act_wr_addr      (dma_act_wr_addr),
      .dma_act_wr_data      (dma_act_wr_data),
      .spad_dma_act_wr_ready(spad_dma_act_wr_ready),
      .spad_dma_act_wr_done (spad_dma_act_wr_done),
      .dma_wgt_wr_valid     (dma_wgt_wr_valid),
      .dma_wgt_wr_bank      (dma_wgt_wr_bank),
      .dma_wgt_wr_addr      (dma_wgt_wr_addr),
      .dma_wgt_wr_data      (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready(spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done (spad_dma_wgt_wr_done),
      .araddr               (araddr),
      .arlen                (arlen),
      .arvalid              (arvalid),
      .arready              (arready),
      .rdata                (rdata),
      .rresp                (rresp),
      .rlast                (rlast),
      .rvalid               (rvalid),
      .rready               (rready)
  );

  wf_dma_wr u_wr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_wr_valid          (cmd_wr_valid),
      .cmd_wr_cmd            (cmd_wr_cmd),
      .dma_wr_ready          (dma_wr_ready),
      .cmd_st_valid          (cmd_st_valid),
      .cmd_st_cmd            (cmd_st_cmd),
      .dma_st_ready          (dma_st_ready),
      .dma_wr_done           (dma_wr_done),
      .dma_wr_done_err       (dma_wr_done_err),
      .dma_wr_done_tag       (dma_wr_done_tag),
      .dma_wr_done_status    (dma_wr_done_status),
      .dma_wr_resp_err       (dma_wr_resp_err),
      .dma_wr_resp_tag       (dma_wr_resp_tag),
      .dma_rd_resp_err       (dma_rd_resp_err),
      .dma_rd_resp_tag       (dma_rd_resp_tag),
      .cmd_flush             (cmd_flush),
      .cmd_clear             (cmd_clear),
      .dma_stores_done       (dma_stores_done),
      .dma_wr_idle           (dma_wr_idle),
      .tok_act_use           (tok_act_use),
      .tok_act_full          (tok_act_full),
      .tok_out_rows          (tok_out_rows),
      .dma_act_release       (dma_act_release),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (dma_act_rd_bank),
      .dma_act_rd_addr       (dma_act_rd_addr),
      .spad_dma_rd_ready     (spad_dma_rd_ready),
      .spad_dma_rd_data_valid(spad_dma_rd_data_valid),
      .spad_dma_rd_data      (spad_dma_rd_data),
      .awaddr                (awaddr),
      .awlen                 (awlen),
      .awvalid               (awvalid),
      .awready               (awready),
      .wdata                 (wdata),
      .wlast                 (wlast),
      .wvalid                (wvalid),
      .wready                (wready),
      .bresp                 (bresp),
      .bvalid                (bvalid),
      .bready                (bready)
  );

  // Keep idle combinational from registers. A registered copy would still read
  // high in the cycle an address is raised, and a clear there would drop it.
  assign dma_idle = dma_rd_idle && dma_wr_idle;

endmodule
