// Wilberforce-NPU top level

module wf_npu_top (
    input  wire        clk,
    input  wire        rst_n,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [3:0]  pstrb,
    input  wire [2:0]  pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire [3:0]  awid,
    output wire [31:0] awaddr,
    output wire [7:0]  awlen,
    output wire [2:0]  awsize,
    output wire [1:0]  awburst,
    output wire        awlock,
    output wire [3:0]  awcache,
    output wire [2:0]  awprot,
    output wire        awvalid,
    input  wire        awready,
    output wire [63:0] wdata,
    output wire [7:0]  wstrb,
    output wire        wlast,
    output wire        wvalid,
    input  wire        wready,
    input  wire [3:0]  bid,
    input  wire [1:0]  bresp,
    input  wire        bvalid,
    output wire        bready,
    output wire [3:0]  arid,
    output wire [31:0] araddr,
    output wire [7:0]  arlen,
    output wire [2:0]  arsize,
    output wire [1:0]  arburst,
    output wire        arlock,
    output wire [3:0]  arcache,
    output wire [2:0]  arprot,
    output wire        arvalid,
    input  wire        arready,
    input  wire [3:0]  rid,
    input  wire [63:0] rdata,
    input  wire [1:0]  rresp,
    input  wire        rlast,
    input  wire        rvalid,
    output wire        rready,

    output wire        irq
);

  // Shared constants, of which the top uses only the widths
  /* verilator lint_off UNUSEDPARAM */
`include "wf_params.vh"
`include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reset synchronizer
  wire sys_rst_n;

  wf_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_in_n  (rst_n),
      .rst_out_n (sys_rst_n)
  );

  // Registers to command processor
  wire        regs_enable;
  wire        regs_abort;
  wire        regs_pwr_en;
  wire        regs_push_valid;
  wire [31:0] regs_push_addr;
  wire [7:0]  regs_push_count;
  wire        regs_status_pending;

  // Command processor events and status
  wire        cmd_push_err;
  wire        cmd_ev_job_done;
  wire        cmd_ev_error;
  wire        cmd_ev_abort_done;
  wire [7:0]  cmd_err_code;
  wire [7:0]  cmd_err_layer;
  wire [7:0]  cmd_err_job;
  wire        cmd_busy;
  wire        cmd_draining;
  wire [2:0]  cmd_qlevel;
  wire        cmd_flush_dma;
  wire        cmd_flush_opf;
  wire        cmd_flush_post;
  wire        cmd_clear_dma;
  wire        cmd_clear_opf;
  wire        cmd_clear_tenc;
  wire [NPU_LANES-1:0] cmd_clear_lane;
  wire        cmd_clear_pe;
  wire        cmd_clear_post;
  wire [3:0]  cmd_act_slot_use;
  wire        cmd_wgt_use;

  // Engine command channels
  wire               cmd_rd_valid;
  wire [RCMD_W-1:0]  cmd_rd_cmd;
  wire               dma_rd_ready;
  wire               cmd_wr_valid;
  wire [WCMD_W-1:0]  cmd_wr_cmd;
  wire               dma_wr_ready;
  wire               cmd_st_valid;
  wire [WCMD_W-1:0]  cmd_st_cmd;
  wire               dma_st_ready;
  wire               cmd_cmp_valid;
  wire [CCMD_W-1:0]  cmd_cmp_cmd;
  wire               opf_cmp_ready;

  // DMA responses
  wire         dma_desc_valid;
  wire [255:0] dma_desc_data;
  wire         dma_rd_err;
  wire [3:0]   dma_rd_err_tag;
  wire         dma_wr_done;
  wire         dma_wr_done_err;
  wire [3:0]   dma_wr_done_tag;
  wire         dma_wr_done_status;
  wire         dma_idle;

  // Slot tokens
  wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  wire [SPAD_ACT_SLOTS-1:0]               tok_act_full;
  wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0]   tok_act_rows;
  wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0]   tok_out_rows;
  wire [SPAD_ACT_SLOTS-1:0]               dma_act_row;
  wire [SPAD_WGT_SLOTS-1:0]               tok_wgt_full;
  wire [SPAD_ACT_SLOTS-1:0]               dma_act_fill;
  wire [SPAD_ACT_SLOTS-1:0]               dma_act_release;
  wire [SPAD_WGT_SLOTS-1:0]               dma_wgt_fill;
  wire [SPAD_ACT_SLOTS-1:0]               post_act_fill;
  wire [SPAD_ACT_SLOTS*POST_ROWS_W-1:0]   post_act_rows;
  wire [SPAD_ACT_SLOTS-1:0]               opf_act_release;
  wire [SPAD_WGT_SLOTS-1:0]               opf_wgt_release;

  // Scratchpad ports
  wire [SPAD_ACT_BANKS-1:0]              opf_act_rd_en;
  wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0]  opf_act_rd_addr;
  wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0]  spad_act_rd_data;
  wire [SPAD_WGT_BANKS-1:0]              opf_wgt_rd_en;
  wire [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0]  opf_wgt_rd_addr;
  wire [SPAD_WGT_BANKS*SPAD_WORD_W-1:0]  spad_wgt_rd_data;
  wire [SPAD_ACT_BANKS-1:0]              post_wr_valid;
  wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0]  post_wr_addr;
  wire [SPAD_ACT_BANKS*SPAD_WORD_W-1:0]  post_wr_data;
  wire [SPAD_ACT_BANKS-1:0]              spad_post_wr_ready;
  wire [SPAD_ACT_BANKS-1:0]              spad_post_wr_done;
  wire                                   dma_act_wr_valid;
  wire [2:0]                             dma_act_wr_bank;
  wire [SPAD_ACT_AW-1:0]                 dma_act_wr_addr;
  wire [SPAD_WORD_W-1:0]                 dma_act_wr_data;
  wire                                   spad_dma_act_wr_ready;
  wire [SPAD_ACT_BANKS-1:0]              spad_dma_act_wr_done;
  wire                                   dma_wgt_wr_valid;
  wire [1:0]                             dma_wgt_wr_bank;
  wire [SPAD_WGT_AW-1:0]                 dma_wgt_wr_addr;
  wire [SPAD_WORD_W-1:0]                 dma_wgt_wr_data;
  wire                                   spad_dma_wgt_wr_ready;
  wire [SPAD_WGT_BANKS-1:0]              spad_dma_wgt_wr_done;
  wire                                   dma_act_rd_valid;
  wire [2:0]                             dma_act_rd_bank;
  wire [SPAD_ACT_AW-1:0]                 dma_act_rd_addr;
  wire                                   spad_dma_rd_ready;
  wire                                   spad_dma_rd_data_valid;
  wire [SPAD_WORD_W-1:0]                 spad_dma_rd_data;
  wire [SPAD_ACT_BANKS*2-1:0]            pwr_act_sleep;
  wire [SPAD_WGT_BANKS-1:0]              pwr_wgt_sleep;

  // Operand sets into the term encoder
  wire                      opf_set_valid;
  wire                      tenc_set_ready;
  wire [NPU_COL_OPD_W-1:0]  opf_set_act;
  wire [NPU_ROW_OPD_W-1:0]  opf_set_wgt;
  wire                      opf_set_wgt_reuse;
  wire [NPU_LEN_W-1:0]      opf_set_lmin;
  wire                      opf_set_acc;
  wire                      opf_set_first;
  wire                      opf_set_last;
  wire [NPU_ROWS-1:0]       opf_set_row_mask;
  wire [NPU_COLS-1:0]       opf_set_col_mask;
  wire [NPU_TAG_W-1:0]      opf_set_tag;

  // Pass records
  wire               opf_pass_valid;
  wire [PASS_W-1:0]  opf_pass;
  wire               post_pass_ready;

  // Term buses and cycle control
  wire [NPU_COL_LANES-1:0]            tenc_col_valid;
  wire [NPU_COL_LANES-1:0]            tenc_col_sign;
  wire [NPU_COL_LANES*NPU_EXP_W-1:0]  tenc_col_exp;
  wire [NPU_ROW_LANES-1:0]            tenc_row_valid;
  wire [NPU_ROW_LANES-1:0]            tenc_row_sign;
  wire [NPU_ROW_LANES*NPU_EXP_W-1:0]  tenc_row_exp;
  wire                                tenc_cyc_valid;
  wire                                tenc_cyc_acc;
  wire                                tenc_cyc_flush;
  wire                                tenc_cyc_last;
  wire [NPU_ROWS-1:0]                 tenc_row_mask;
  wire [NPU_COLS-1:0]                 tenc_col_mask;

  // Drain
  wire                    arr_drain_valid;
  wire [NPU_DRAIN_W-1:0]  arr_drain_data;
  wire                    post_drain_ack;

  // Layer statistics
  wire                    tenc_stat_step;
  wire                    tenc_stat_start;
  wire [NPU_PAIRS_W-1:0]  tenc_stat_pairs;
  wire [NPU_TAG_W-1:0]    tenc_stat_tag;
  wire                    tenc_stat_wait_drain;
  wire                    opf_stat_wait_dma;
  wire [NPU_TAG_W-1:0]    opf_stat_tag;
  wire                    post_stat_wait_slot;
  wire                    post_layer_done;
  wire [NPU_TAG_W-1:0]    post_layer_done_tag;
  wire                    post_idle;

  wf_regs u_regs (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .regs_enable         (regs_enable),
      .regs_abort          (regs_abort),
      .regs_pwr_en         (regs_pwr_en),
      .regs_push_valid     (regs_push_valid),
      .regs_push_addr      (regs_push_addr),
      .regs_push_count     (regs_push_count),
      .regs_status_pending (regs_status_pending),
      .cmd_push_err        (cmd_push_err),
      .cmd_ev_job_done     (cmd_ev_job_done),
      .cmd_ev_error        (cmd_ev_error),
      .cmd_ev_abort_done   (cmd_ev_abort_done),
      .cmd_err_code        (cmd_err_code),
      .cmd_err_layer       (cmd_err_layer),
      .cmd_err_job         (cmd_err_job),
      .cmd_busy            (cmd_busy),
      .cmd_draining        (cmd_draining),
      .cmd_qlevel          (cmd_qlevel),
      .irq                 (irq)
  );

  wf_cmd u_cmd (
      .clk                  (clk),
      .rst_n                (sys_rst_n),
      .regs_enable          (regs_enable),
      .regs_abort           (regs_abort),
      .regs_push_valid      (regs_push_valid),
      .regs_push_addr       (regs_push_addr),
      .regs_push_count      (regs_push_count),
      .regs_status_pending  (regs_status_pending),
      .cmd_push_err         (cmd_push_err),
      .cmd_ev_job_done      (cmd_ev_job_done),
      .cmd_ev_error         (cmd_ev_error),
      .cmd_ev_abort_done    (cmd_ev_abort_done),
      .cmd_err_code         (cmd_err_code),
      .cmd_err_layer        (cmd_err_layer),
      .cmd_err_job          (cmd_err_job),
      .cmd_busy             (cmd_busy),
      .cmd_draining         (cmd_draining),
      .cmd_qlevel           (cmd_qlevel),
      .cmd_rd_valid         (cmd_rd_valid),
      .cmd_rd_cmd           (cmd_rd_cmd),
      .dma_rd_ready         (dma_rd_ready),
      .cmd_wr_valid         (cmd_wr_valid),
      .cmd_wr_cmd           (cmd_wr_cmd),
      .dma_wr_ready         (dma_wr_ready),
      .cmd_st_valid         (cmd_st_valid),
      .cmd_st_cmd           (cmd_st_cmd),
      .dma_st_ready         (dma_st_ready),
      .cmd_cmp_valid        (cmd_cmp_valid),
      .cmd_cmp_cmd          (cmd_cmp_cmd),
      .opf_cmp_ready        (opf_cmp_ready),
      .dma_desc_valid       (dma_desc_valid),
      .dma_desc_data        (dma_desc_data),
      .dma_rd_err           (dma_rd_err),
      .dma_rd_err_tag       (dma_rd_err_tag),
      .dma_wr_done          (dma_wr_done),
      .dma_wr_done_err      (dma_wr_done_err),
      .dma_wr_done_tag      (dma_wr_done_tag),
      .dma_wr_done_status   (dma_wr_done_status),
      .dma_idle             (dma_idle),
      .post_idle            (post_idle),
      .tok_act_use          (tok_act_use),
      .tok_act_full         (tok_act_full),
      .tok_wgt_full         (tok_wgt_full),
      .tok_act_rows         (tok_act_rows),
      .tok_out_rows         (tok_out_rows),
      .dma_act_fill         (dma_act_fill),
      .dma_act_row          (dma_act_row),
      .dma_act_release      (dma_act_release),
      .dma_wgt_fill         (dma_wgt_fill),
      .post_act_fill        (post_act_fill),
      .post_act_rows        (post_act_rows),
      .opf_act_release      (opf_act_release),
      .opf_wgt_release      (opf_wgt_release),
      .post_layer_done      (post_layer_done),
      .post_layer_done_tag  (post_layer_done_tag),
      .tenc_stat_step       (tenc_stat_step),
      .tenc_stat_start      (tenc_stat_start),
      .tenc_stat_pairs      (tenc_stat_pairs),
      .tenc_stat_tag        (tenc_stat_tag),
      .tenc_stat_wait_drain (tenc_stat_wait_drain),
      .opf_stat_wait_dma    (opf_stat_wait_dma),
      .opf_stat_tag         (opf_stat_tag),
      .post_stat_wait_slot  (post_stat_wait_slot),
      .cmd_flush_dma        (cmd_flush_dma),
      .cmd_flush_opf        (cmd_flush_opf),
      .cmd_flush_post       (cmd_flush_post),
      .cmd_clear_dma        (cmd_clear_dma),
      .cmd_clear_opf        (cmd_clear_opf),
      .cmd_clear_tenc       (cmd_clear_tenc),
      .cmd_clear_lane       (cmd_clear_lane),
      .cmd_clear_pe         (cmd_clear_pe),
      .cmd_clear_post       (cmd_clear_post),
      .cmd_act_slot_use     (cmd_act_slot_use),
      .cmd_wgt_use          (cmd_wgt_use)
  );

  wf_dma u_dma (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .cmd_rd_valid           (cmd_rd_valid),
      .cmd_rd_cmd             (cmd_rd_cmd),
      .dma_rd_ready           (dma_rd_ready),
      .cmd_wr_valid           (cmd_wr_valid),
      .cmd_wr_cmd             (cmd_wr_cmd),
      .dma_wr_ready           (dma_wr_ready),
      .cmd_st_valid           (cmd_st_valid),
      .cmd_st_cmd             (cmd_st_cmd),
      .dma_st_ready           (dma_st_ready),
      .dma_desc_valid         (dma_desc_valid),
      .dma_desc_data          (dma_desc_data),
      .dma_rd_err             (dma_rd_err),
      .dma_rd_err_tag         (dma_rd_err_tag),
      .dma_wr_done            (dma_wr_done),
      .dma_wr_done_err        (dma_wr_done_err),
      .dma_wr_done_tag        (dma_wr_done_tag),
      .dma_wr_done_status     (dma_wr_done_status),
      .cmd_flush              (cmd_flush_dma),
      .cmd_clear              (cmd_clear_dma),
      .dma_idle               (dma_idle),
      .tok_act_use            (tok_act_use),
      .tok_act_full           (tok_act_full),
      .tok_out_rows           (tok_out_rows),
      .tok_wgt_full           (tok_wgt_full),
      .dma_act_fill           (dma_act_fill),
      .dma_act_row            (dma_act_row),
      .dma_act_release        (dma_act_release),
      .dma_wgt_fill           (dma_wgt_fill),
      .dma_act_wr_valid       (dma_act_wr_valid),
      .dma_act_wr_bank        (dma_act_wr_bank),
      .dma_act_wr_addr        (dma_act_wr_addr),
      .dma_act_wr_data        (dma_act_wr_data),
      .spad_dma_act_wr_ready  (spad_dma_act_wr_ready),
      .spad_dma_act_wr_done   (spad_dma_act_wr_done),
      .dma_wgt_wr_valid       (dma_wgt_wr_valid),
      .dma_wgt_wr_bank        (dma_wgt_wr_bank),
      .dma_wgt_wr_addr        (dma_wgt_wr_addr),
      .dma_wgt_wr_data        (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready  (spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done   (spad_dma_wgt_wr_done),
      .dma_act_rd_valid       (dma_act_rd_valid),
      .dma_act_rd_bank        (dma_act_rd_bank),
      .dma_act_rd_addr        (dma_act_rd_addr),
      .spad_dma_rd_ready      (spad_dma_rd_ready),
      .spad_dma_rd_data_valid (spad_dma_rd_data_valid),
      .spad_dma_rd_data       (spad_dma_rd_data),
      .awid                   (awid),
      .awaddr                 (awaddr),
      .awlen                  (awlen),
      .awsize                 (awsize),
      .awburst                (awburst),
      .awlock                 (awlock),
      .awcache                (awcache),
      .awprot                 (awprot),
      .awvalid                (awvalid),
      .awready                (awready),
      .wdata                  (wdata),
      .wstrb                  (wstrb),
      .wlast                  (wlast),
      .wvalid                 (wvalid),
      .wready                 (wready),
      .bid                    (bid),
      .bresp                  (bresp),
      .bvalid                 (bvalid),
      .bready                 (bready),
      .arid                   (arid),
      .araddr                 (araddr),
      .arlen                  (arlen),
      .arsize                 (arsize),
      .arburst                (arburst),
      .arlock                 (arlock),
      .arcache                (arcache),
      .arprot                 (arprot),
      .arvalid                (arvalid),
      .arready                (arready),
      .rid                    (rid),
      .rdata                  (rdata),
      .rresp                  (rresp),
      .rlast                  (rlast),
      .rvalid                 (rvalid),
      .rready                 (rready)
  );

  wf_spad u_spad (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .opf_act_rd_en          (opf_act_rd_en),
      .opf_act_rd_addr        (opf_act_rd_addr),
      .spad_act_rd_data       (spad_act_rd_data),
      .opf_wgt_rd_en          (opf_wgt_rd_en),
      .opf_wgt_rd_addr        (opf_wgt_rd_addr),
      .spad_wgt_rd_data       (spad_wgt_rd_data),
      .post_wr_valid          (post_wr_valid),
      .post_wr_addr           (post_wr_addr),
      .post_wr_data           (post_wr_data),
      .spad_post_wr_ready     (spad_post_wr_ready),
      .spad_post_wr_done      (spad_post_wr_done),
      .dma_act_wr_valid       (dma_act_wr_valid),
      .dma_act_wr_bank        (dma_act_wr_bank),
      .dma_act_wr_addr        (dma_act_wr_addr),
      .dma_act_wr_data        (dma_act_wr_data),
      .spad_dma_act_wr_ready  (spad_dma_act_wr_ready),
      .spad_dma_act_wr_done   (spad_dma_act_wr_done),
      .dma_wgt_wr_valid       (dma_wgt_wr_valid),
      .dma_wgt_wr_bank        (dma_wgt_wr_bank),
      .dma_wgt_wr_addr        (dma_wgt_wr_addr),
      .dma_wgt_wr_data        (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready  (spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done   (spad_dma_wgt_wr_done),
      .dma_act_rd_valid       (dma_act_rd_valid),
      .dma_act_rd_bank        (dma_act_rd_bank),
      .dma_act_rd_addr        (dma_act_rd_addr),
      .spad_dma_rd_ready      (spad_dma_rd_ready),
      .spad_dma_rd_data_valid (spad_dma_rd_data_valid),
      .spad_dma_rd_data       (spad_dma_rd_data),
      .pwr_act_sleep          (pwr_act_sleep),
      .pwr_wgt_sleep          (pwr_wgt_sleep)
  );

  wf_opf u_opf (
      .clk               (clk),
      .rst_n             (sys_rst_n),
      .cmd_cmp_valid     (cmd_cmp_valid),
      .cmd_cmp_cmd       (cmd_cmp_cmd),
      .opf_cmp_ready     (opf_cmp_ready),
      .cmd_flush         (cmd_flush_opf),
      .cmd_clear         (cmd_clear_opf),
      .tok_act_use       (tok_act_use),
      .tok_act_full      (tok_act_full),
      .tok_act_rows      (tok_act_rows),
      .tok_wgt_full      (tok_wgt_full),
      .opf_act_release   (opf_act_release),
      .opf_wgt_release   (opf_wgt_release),
      .opf_act_rd_en     (opf_act_rd_en),
      .opf_act_rd_addr   (opf_act_rd_addr),
      .spad_act_rd_data  (spad_act_rd_data),
      .opf_wgt_rd_en     (opf_wgt_rd_en),
      .opf_wgt_rd_addr   (opf_wgt_rd_addr),
      .spad_wgt_rd_data  (spad_wgt_rd_data),
      .opf_set_valid     (opf_set_valid),
      .tenc_set_ready    (tenc_set_ready),
      .opf_set_act       (opf_set_act),
      .opf_set_wgt       (opf_set_wgt),
      .opf_set_wgt_reuse (opf_set_wgt_reuse),
      .opf_set_lmin      (opf_set_lmin),
      .opf_set_acc       (opf_set_acc),
      .opf_set_first     (opf_set_first),
      .opf_set_last      (opf_set_last),
      .opf_set_row_mask  (opf_set_row_mask),
      .opf_set_col_mask  (opf_set_col_mask),
      .opf_set_tag       (opf_set_tag),
      .opf_pass_valid    (opf_pass_valid),
      .opf_pass          (opf_pass),
      .post_pass_ready   (post_pass_ready),
      .opf_stat_wait_dma (opf_stat_wait_dma),
      .opf_stat_tag      (opf_stat_tag)
  );

  wf_tenc u_tenc (
      .clk                  (clk),
      .rst_n                (sys_rst_n),
      .cmd_clear            (cmd_clear_tenc),
      .cmd_clear_lane       (cmd_clear_lane),
      .opf_set_valid        (opf_set_valid),
      .tenc_set_ready       (tenc_set_ready),
      .opf_set_act          (opf_set_act),
      .opf_set_wgt          (opf_set_wgt),
      .opf_set_wgt_reuse    (opf_set_wgt_reuse),
      .opf_set_lmin         (opf_set_lmin),
      .opf_set_acc          (opf_set_acc),
      .opf_set_first        (opf_set_first),
      .opf_set_last         (opf_set_last),
      .opf_set_row_mask     (opf_set_row_mask),
      .opf_set_col_mask     (opf_set_col_mask),
      .opf_set_tag          (opf_set_tag),
      .tenc_col_valid       (tenc_col_valid),
      .tenc_col_sign        (tenc_col_sign),
      .tenc_col_exp         (tenc_col_exp),
      .tenc_row_valid       (tenc_row_valid),
      .tenc_row_sign        (tenc_row_sign),
      .tenc_row_exp         (tenc_row_exp),
      .tenc_cyc_valid       (tenc_cyc_valid),
      .tenc_cyc_acc         (tenc_cyc_acc),
      .tenc_cyc_flush       (tenc_cyc_flush),
      .tenc_cyc_last        (tenc_cyc_last),
      .tenc_row_mask        (tenc_row_mask),
      .tenc_col_mask        (tenc_col_mask),
      .post_drain_ack       (post_drain_ack),
      .tenc_stat_step       (tenc_stat_step),
      .tenc_stat_start      (tenc_stat_start),
      .tenc_stat_pairs      (tenc_stat_pairs),
      .tenc_stat_tag        (tenc_stat_tag),
      .tenc_stat_wait_drain (tenc_stat_wait_drain)
  );

  wf_pe_array u_pe_array (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .cmd_clear       (cmd_clear_pe),
      .regs_pwr_en     (regs_pwr_en),
      .tenc_col_valid  (tenc_col_valid),
      .tenc_col_sign   (tenc_col_sign),
      .tenc_col_exp    (tenc_col_exp),
      .tenc_row_valid  (tenc_row_valid),
      .tenc_row_sign   (tenc_row_sign),
      .tenc_row_exp    (tenc_row_exp),
      .tenc_cyc_valid  (tenc_cyc_valid),
      .tenc_cyc_acc    (tenc_cyc_acc),
      .tenc_cyc_flush  (tenc_cyc_flush),
      .tenc_cyc_last   (tenc_cyc_last),
      .tenc_row_mask   (tenc_row_mask),
      .tenc_col_mask   (tenc_col_mask),
      .arr_drain_valid (arr_drain_valid),
      .arr_drain_data  (arr_drain_data),
      .post_drain_ack  (post_drain_ack)
  );

  wf_post u_post (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
      .cmd_flush           (cmd_flush_post),
      .cmd_clear           (cmd_clear_post),
      .post_idle           (post_idle),
      .opf_pass_valid      (opf_pass_valid),
      .opf_pass            (opf_pass),
      .post_pass_ready     (post_pass_ready),
      .arr_drain_valid     (arr_drain_valid),
      .arr_drain_data      (arr_drain_data),
      .post_drain_ack      (post_drain_ack),
      .post_wr_valid       (post_wr_valid),
      .post_wr_addr        (post_wr_addr),
      .post_wr_data        (post_wr_data),
      .spad_post_wr_ready  (spad_post_wr_ready),
      .spad_post_wr_done   (spad_post_wr_done),
      .tok_act_use         (tok_act_use),
      .tok_act_full        (tok_act_full),
      .post_act_fill       (post_act_fill),
      .post_act_rows       (post_act_rows),
      .post_layer_done     (post_layer_done),
      .post_layer_done_tag (post_layer_done_tag),
      .post_stat_wait_slot (post_stat_wait_slot)
  );

  wf_pwr u_pwr (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .regs_pwr_en      (regs_pwr_en),
      .cmd_busy         (cmd_busy),
      .cmd_act_slot_use (cmd_act_slot_use),
      .cmd_wgt_use      (cmd_wgt_use),
      .pwr_act_sleep    (pwr_act_sleep),
      .pwr_wgt_sleep    (pwr_wgt_sleep)
  );

endmodule
