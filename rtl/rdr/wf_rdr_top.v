// Wilberforce radar chain top level

module wf_rdr_top (
    input wire clk,
    input wire rst_n,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire [ 3:0] awid,
    output wire [31:0] awaddr,
    output wire [ 7:0] awlen,
    output wire [ 2:0] awsize,
    output wire [ 1:0] awburst,
    output wire        awlock,
    output wire [ 3:0] awcache,
    output wire [ 2:0] awprot,
    output wire        awvalid,
    input  wire        awready,
    output wire [63:0] wdata,
    output wire [ 7:0] wstrb,
    output wire        wlast,
    output wire        wvalid,
    input  wire        wready,
    input  wire [ 3:0] bid,
    input  wire [ 1:0] bresp,
    input  wire        bvalid,
    output wire        bready,
    output wire [ 3:0] arid,
    output wire [31:0] araddr,
    output wire [ 7:0] arlen,
    output wire [ 2:0] arsize,
    output wire [ 1:0] arburst,
    output wire        arlock,
    output wire [ 3:0] arcache,
    output wire [ 2:0] arprot,
    output wire        arvalid,
    input  wire        arready,
    input  wire [ 3:0] rid,
    input  wire [63:0] rdata,
    input  wire [ 1:0] rresp,
    input  wire        rlast,
    input  wire        rvalid,
    output wire        rready,

    input  wire chirp_tick,
    output wire irq
);

  // Shared tables, of which the top uses only the widths
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Synchronize reset
  wire sys_rst_n;

  wf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(sys_rst_n)
  );

  // Registers and sequencer
  wire                             reg_enable;
  wire                             reg_pwr_en;
  wire                             reg_abort;
  wire                             reg_credit_clr;
  wire                             reg_push;
  wire [       RDR_AXI_ADDR_W-1:0] reg_push_addr;
  wire                             reg_block;
  wire                             seq_push_refused;
  wire                             seq_busy;
  wire                             seq_drain;
  wire [                      1:0] seq_qlevel;
  wire [           RDR_PASS_W-1:0] seq_pass;
  wire                             seq_axi_idle;
  wire                             seq_ev_frame;
  wire                             seq_ev_error;
  wire                             seq_ev_abort;
  wire [           RDR_CODE_W-1:0] seq_err_code;
  wire [                      7:0] seq_err_field;
  wire [           RDR_PASS_W-1:0] seq_err_pass;
  wire [                      7:0] seq_err_frame;
  wire [          RDR_COUNT_W-1:0] seq_credit_count;
  wire [          RDR_COUNT_W-1:0] seq_credit_debt;

  // Read engine
  wire                             seq_rd_valid;
  wire                             dma_rd_ready;
  wire [       RDR_AXI_ADDR_W-1:0] seq_rd_addr;
  wire [      RDR_CMD_BEATS_W-1:0] seq_rd_beats;
  wire [                      1:0] seq_rd_dest;
  wire                             dma_rd_data_valid;
  wire [       RDR_AXI_DATA_W-1:0] dma_rd_data;
  wire [                      1:0] dma_rd_data_dest;
  wire                             dma_rd_data_last;
  wire                             seq_rd_data_ready;
  wire                             win_rd_data_ready;
  wire                             dma_rd_err;
  wire [                      1:0] dma_rd_err_dest;

  // Write engine
  wire                             pow_wr_valid;
  wire                             dma_pow_wr_ready;
  wire [       RDR_AXI_ADDR_W-1:0] pow_wr_addr;
  wire [      RDR_CMD_BEATS_W-1:0] pow_wr_beats;
  wire                             pow_wdata_valid;
  wire                             dma_pow_wdata_ready;
  wire [       RDR_AXI_DATA_W-1:0] pow_wdata;
  wire                             ang_wr_valid;
  wire                             dma_ang_wr_ready;
  wire [       RDR_AXI_ADDR_W-1:0] ang_wr_addr;
  wire [       RDR_AXI_DATA_W-1:0] ang_wdata;
  wire                             seq_wr_valid;
  wire                             dma_seq_wr_ready;
  wire [       RDR_AXI_ADDR_W-1:0] seq_wr_addr;
  wire                             seq_wdata_valid;
  wire                             dma_seq_wdata_ready;
  wire [       RDR_AXI_DATA_W-1:0] seq_wdata;
  wire                             dma_wr_idle;
  wire                             dma_wr_err;
  wire                             dma_idle;
  wire                             seq_dma_flush;

  // Pass control
  wire [           RDR_DESC_W-1:0] seq_desc;
  wire                             seq_clear;
  wire                             seq_win_load;
  wire                             win_load_done;
  wire                             seq_range_start;
  wire                             cube_range_done;
  wire                             seq_doppler_start;
  wire                             cube_doppler_done;
  wire                             pow_doppler_done;
  wire                             seq_cfar_start;
  wire                             cfar_done;
  wire                             ang_done;
  wire [           RDR_LOG2_W-1:0] seq_fft_log2m;
  wire [     RDR_SCALE_MASK_W-1:0] seq_fft_mask;

  // FFT stream
  wire                             win_fft_valid;
  wire [           RDR_PART_W-1:0] win_fft_re;
  wire [           RDR_PART_W-1:0] win_fft_im;
  wire [            RDR_TAG_W-1:0] win_fft_tag;
  wire                             fft_out_valid;
  wire [           RDR_PART_W-1:0] fft_out_re;
  wire [           RDR_PART_W-1:0] fft_out_im;
  wire [            RDR_BIN_W-1:0] fft_out_bin;
  wire [            RDR_TAG_W-1:0] fft_out_tag;
  wire                             fft_out_last;
  wire [            RDR_SAT_W-1:0] fft_sat_count;
  wire [        RDR_WIN_SAT_W-1:0] win_sat_count;

  // Cube, power, CFAR and angle
  wire                             cube_dop_valid;
  wire [         RDR_SAMPLE_W-1:0] cube_dop_data;
  wire [          RDR_CHIRP_W-1:0] cube_dop_k;
  wire [            RDR_TAG_W-1:0] cube_dop_tag;
  wire                             pow_row_free;
  wire                             ang_cube_rd_valid;
  wire [          RDR_RANGE_W-1:0] ang_cube_rd_r;
  wire [        RDR_DOPPLER_W-1:0] ang_cube_rd_d;
  wire                             cube_ang_valid;
  wire [RDR_CMAX*RDR_SAMPLE_W-1:0] cube_ang_data;
  wire                             ang_win_valid;
  wire [         RDR_SAMPLE_W-1:0] ang_win_data;
  wire [           RDR_CHAN_W-1:0] ang_win_chan;
  wire                             ang_win_pad;
  wire [            RDR_TAG_W-1:0] ang_win_tag;
  wire                             cfar_map_rd_valid;
  wire [       RDR_MAP_ADDR_W-1:0] cfar_map_rd_addr;
  wire [            RDR_LOG_W-1:0] pow_map_rd_data;
  wire                             cfar_det_valid;
  wire                             ang_det_ready;
  wire [          RDR_RANGE_W-1:0] cfar_det_r;
  wire [        RDR_DOPPLER_W-1:0] cfar_det_d;
  wire [            RDR_LOG_W-1:0] cfar_det_power;
  wire [            RDR_LOG_W-1:0] cfar_det_margin;
  wire [          RDR_COUNT_W-1:0] cfar_found;
  wire [            RDR_DET_W-1:0] ang_written;

  // Clock enables and busy flags
  wire                             seq_dma_en;
  wire                             seq_win_en;
  wire                             seq_fft_en;
  wire                             seq_cube_en;
  wire                             seq_pow_en;
  wire                             seq_cfar_en;
  wire                             seq_ang_en;
  wire                             dma_busy;
  wire                             win_busy;
  wire                             fft_busy;
  wire                             cube_busy;
  wire                             pow_busy;
  wire                             cfar_busy;
  wire                             ang_busy;

  // Clock gates
  wire                             dma_clk;
  wire                             win_clk;
  wire                             fft_clk;
  wire                             cube_clk;
  wire                             pow_clk;
  wire                             cfar_clk;
  wire                             ang_clk;

  // Open every gate while in reset and for the first edge after it. Gated
  // flops and their bound checkers then see the reset on a clock edge, and
  // the DMA sets its AXI ready flags on that first edge.
  reg                              gate_warm;

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) gate_warm <= 1'b0;
    else gate_warm <= 1'b1;
  end

  wire gate_all = !reg_pwr_en || seq_clear || !gate_warm;
  wire dma_gate_en = gate_all || seq_dma_en || dma_busy;
  wire win_gate_en = gate_all || seq_win_en || win_busy;
  wire fft_gate_en = gate_all || seq_fft_en || fft_busy;
  wire cube_gate_en = gate_all || seq_cube_en || cube_busy;
  wire pow_gate_en = gate_all || seq_pow_en || pow_busy;
  wire cfar_gate_en = gate_all || seq_cfar_en || cfar_busy;
  wire ang_gate_en = gate_all || seq_ang_en || ang_busy;

  wf_clk_gate u_dma_gate (
      .clk    (clk),
      .en     (dma_gate_en),
      .test_en(1'b0),
      .gclk   (dma_clk)
  );

  wf_clk_gate u_win_gate (
      .clk    (clk),
      .en     (win_gate_en),
      .test_en(1'b0),
      .gclk   (win_clk)
  );

  wf_clk_gate u_fft_gate (
      .clk    (clk),
      .en     (fft_gate_en),
      .test_en(1'b0),
      .gclk   (fft_clk)
  );

  wf_clk_gate u_cube_gate (
      .clk    (clk),
      .en     (cube_gate_en),
      .test_en(1'b0),
      .gclk   (cube_clk)
  );

  wf_clk_gate u_pow_gate (
      .clk    (clk),
      .en     (pow_gate_en),
      .test_en(1'b0),
      .gclk   (pow_clk)
  );

  wf_clk_gate u_cfar_gate (
      .clk    (clk),
      .en     (cfar_gate_en),
      .test_en(1'b0),
      .gclk   (cfar_clk)
  );

  wf_clk_gate u_ang_gate (
      .clk    (clk),
      .en     (ang_gate_en),
      .test_en(1'b0),
      .gclk   (ang_clk)
  );

  // Registers
  wf_rdr_regs u_regs (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .reg_enable      (reg_enable),
      .reg_pwr_en      (reg_pwr_en),
      .reg_abort       (reg_abort),
      .reg_credit_clr  (reg_credit_clr),
      .reg_push        (reg_push),
      .reg_push_addr   (reg_push_addr),
      .reg_block       (reg_block),
      .seq_push_refused(seq_push_refused),
      .seq_busy        (seq_busy),
      .seq_drain       (seq_drain),
      .seq_qlevel      (seq_qlevel),
      .seq_pass        (seq_pass),
      .seq_axi_idle    (seq_axi_idle),
      .seq_ev_frame    (seq_ev_frame),
      .seq_ev_error    (seq_ev_error),
      .seq_ev_abort    (seq_ev_abort),
      .seq_err_code    (seq_err_code),
      .seq_err_field   (seq_err_field),
      .seq_err_pass    (seq_err_pass),
      .seq_err_frame   (seq_err_frame),
      .seq_credit_count(seq_credit_count),
      .seq_credit_debt (seq_credit_debt),
      .irq             (irq)
  );

  // Sequencer
  wf_rdr_seq u_seq (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .chirp_tick         (chirp_tick),
      .reg_enable         (reg_enable),
      .reg_abort          (reg_abort),
      .reg_credit_clr     (reg_credit_clr),
      .reg_push           (reg_push),
      .reg_push_addr      (reg_push_addr),
      .reg_block          (reg_block),
      .seq_push_refused   (seq_push_refused),
      .seq_busy           (seq_busy),
      .seq_drain          (seq_drain),
      .seq_qlevel         (seq_qlevel),
      .seq_pass           (seq_pass),
      .seq_axi_idle       (seq_axi_idle),
      .seq_ev_frame       (seq_ev_frame),
      .seq_ev_error       (seq_ev_error),
      .seq_ev_abort       (seq_ev_abort),
      .seq_err_code       (seq_err_code),
      .seq_err_field      (seq_err_field),
      .seq_err_pass       (seq_err_pass),
      .seq_err_frame      (seq_err_frame),
      .seq_credit_count   (seq_credit_count),
      .seq_credit_debt    (seq_credit_debt),
      .seq_rd_valid       (seq_rd_valid),
      .dma_rd_ready       (dma_rd_ready),
      .seq_rd_addr        (seq_rd_addr),
      .seq_rd_beats       (seq_rd_beats),
      .seq_rd_dest        (seq_rd_dest),
      .dma_rd_data_valid  (dma_rd_data_valid),
      .dma_rd_data        (dma_rd_data),
      .dma_rd_data_dest   (dma_rd_data_dest),
      .dma_rd_data_last   (dma_rd_data_last),
      .seq_rd_data_ready  (seq_rd_data_ready),
      .dma_rd_err         (dma_rd_err),
      .dma_rd_err_dest    (dma_rd_err_dest),
      .seq_wr_valid       (seq_wr_valid),
      .dma_seq_wr_ready   (dma_seq_wr_ready),
      .seq_wr_addr        (seq_wr_addr),
      .seq_wdata_valid    (seq_wdata_valid),
      .dma_seq_wdata_ready(dma_seq_wdata_ready),
      .seq_wdata          (seq_wdata),
      .dma_wr_idle        (dma_wr_idle),
      .dma_wr_err         (dma_wr_err),
      .dma_idle           (dma_idle),
      .seq_dma_flush      (seq_dma_flush),
      .seq_desc           (seq_desc),
      .seq_clear          (seq_clear),
      .seq_win_load       (seq_win_load),
      .win_load_done      (win_load_done),
      .seq_range_start    (seq_range_start),
      .cube_range_done    (cube_range_done),
      .seq_doppler_start  (seq_doppler_start),
      .pow_doppler_done   (pow_doppler_done),
      .seq_cfar_start     (seq_cfar_start),
      .cfar_done          (cfar_done),
      .ang_done           (ang_done),
      .seq_fft_log2m      (seq_fft_log2m),
      .seq_fft_mask       (seq_fft_mask),
      .fft_busy           (fft_busy),
      .fft_sat_count      (fft_sat_count),
      .win_sat_count      (win_sat_count),
      .cfar_found         (cfar_found),
      .ang_written        (ang_written),
      .seq_dma_en         (seq_dma_en),
      .seq_win_en         (seq_win_en),
      .seq_fft_en         (seq_fft_en),
      .seq_cube_en        (seq_cube_en),
      .seq_pow_en         (seq_pow_en),
      .seq_cfar_en        (seq_cfar_en),
      .seq_ang_en         (seq_ang_en)
  );

  // DMA
  wf_rdr_dma u_dma (
      .clk                (dma_clk),
      .rst_n              (sys_rst_n),
      .awid               (awid),
      .awaddr             (awaddr),
      .awlen              (awlen),
      .awsize             (awsize),
      .awburst            (awburst),
      .awlock             (awlock),
      .awcache            (awcache),
      .awprot             (awprot),
      .awvalid            (awvalid),
      .awready            (awready),
      .wdata              (wdata),
      .wstrb              (wstrb),
      .wlast              (wlast),
      .wvalid             (wvalid),
      .wready             (wready),
      .bid                (bid),
      .bresp              (bresp),
      .bvalid             (bvalid),
      .bready             (bready),
      .arid               (arid),
      .araddr             (araddr),
      .arlen              (arlen),
      .arsize             (arsize),
      .arburst            (arburst),
      .arlock             (arlock),
      .arcache            (arcache),
      .arprot             (arprot),
      .arvalid            (arvalid),
      .arready            (arready),
      .rid                (rid),
      .rdata              (rdata),
      .rresp              (rresp),
      .rlast              (rlast),
      .rvalid             (rvalid),
      .rready             (rready),
      .seq_clear          (seq_clear),
      .seq_dma_flush      (seq_dma_flush),
      .seq_rd_valid       (seq_rd_valid),
      .dma_rd_ready       (dma_rd_ready),
      .seq_rd_addr        (seq_rd_addr),
      .seq_rd_beats       (seq_rd_beats),
      .seq_rd_dest        (seq_rd_dest),
      .dma_rd_data_valid  (dma_rd_data_valid),
      .dma_rd_data        (dma_rd_data),
      .dma_rd_data_dest   (dma_rd_data_dest),
      .dma_rd_data_last   (dma_rd_data_last),
      .seq_rd_data_ready  (seq_rd_data_ready),
      .win_rd_data_ready  (win_rd_data_ready),
      .dma_rd_err         (dma_rd_err),
      .dma_rd_err_dest    (dma_rd_err_dest),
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
      .dma_idle           (dma_idle),
      .dma_busy           (dma_busy)
  );

  // Window unit
  wf_rdr_win u_win (
      .clk              (win_clk),
      .rst_n            (sys_rst_n),
      .seq_desc         (seq_desc),
      .seq_clear        (seq_clear),
      .seq_win_load     (seq_win_load),
      .seq_range_start  (seq_range_start),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data      (dma_rd_data),
      .dma_rd_data_dest (dma_rd_data_dest),
      .dma_rd_data_last (dma_rd_data_last),
      .win_rd_data_ready(win_rd_data_ready),
      .win_load_done    (win_load_done),
      .cube_dop_valid   (cube_dop_valid),
      .cube_dop_data    (cube_dop_data),
      .cube_dop_k       (cube_dop_k),
      .cube_dop_tag     (cube_dop_tag),
      .ang_win_valid    (ang_win_valid),
      .ang_win_data     (ang_win_data),
      .ang_win_chan     (ang_win_chan),
      .ang_win_pad      (ang_win_pad),
      .ang_win_tag      (ang_win_tag),
      .win_fft_valid    (win_fft_valid),
      .win_fft_re       (win_fft_re),
      .win_fft_im       (win_fft_im),
      .win_fft_tag      (win_fft_tag),
      .win_sat_count    (win_sat_count),
      .win_busy         (win_busy)
  );

  // FFT engine
  wf_rdr_fft u_fft (
      .clk          (fft_clk),
      .rst_n        (sys_rst_n),
      .seq_clear    (seq_clear),
      .seq_fft_log2m(seq_fft_log2m),
      .seq_fft_mask (seq_fft_mask),
      .win_fft_valid(win_fft_valid),
      .win_fft_re   (win_fft_re),
      .win_fft_im   (win_fft_im),
      .win_fft_tag  (win_fft_tag),
      .fft_out_valid(fft_out_valid),
      .fft_out_re   (fft_out_re),
      .fft_out_im   (fft_out_im),
      .fft_out_bin  (fft_out_bin),
      .fft_out_tag  (fft_out_tag),
      .fft_out_last (fft_out_last),
      .fft_sat_count(fft_sat_count),
      .fft_busy     (fft_busy)
  );

  // Cube
  wf_rdr_cube u_cube (
      .clk              (cube_clk),
      .rst_n            (sys_rst_n),
      .seq_desc         (seq_desc),
      .seq_clear        (seq_clear),
      .seq_range_start  (seq_range_start),
      .seq_doppler_start(seq_doppler_start),
      .fft_out_valid    (fft_out_valid),
      .fft_out_re       (fft_out_re),
      .fft_out_im       (fft_out_im),
      .fft_out_bin      (fft_out_bin),
      .fft_out_tag      (fft_out_tag),
      .cube_range_done  (cube_range_done),
      .cube_doppler_done(cube_doppler_done),
      .cube_dop_valid   (cube_dop_valid),
      .cube_dop_data    (cube_dop_data),
      .cube_dop_k       (cube_dop_k),
      .cube_dop_tag     (cube_dop_tag),
      .pow_row_free     (pow_row_free),
      .ang_cube_rd_valid(ang_cube_rd_valid),
      .ang_cube_rd_r    (ang_cube_rd_r),
      .ang_cube_rd_d    (ang_cube_rd_d),
      .cube_ang_valid   (cube_ang_valid),
      .cube_ang_data    (cube_ang_data),
      .cube_busy        (cube_busy)
  );

  // Power and map
  wf_rdr_pow u_pow (
      .clk                (pow_clk),
      .rst_n              (sys_rst_n),
      .seq_desc           (seq_desc),
      .seq_doppler_start  (seq_doppler_start),
      .seq_clear          (seq_clear),
      .fft_out_valid      (fft_out_valid),
      .fft_out_re         (fft_out_re),
      .fft_out_im         (fft_out_im),
      .fft_out_bin        (fft_out_bin),
      .fft_out_tag        (fft_out_tag),
      .fft_out_last       (fft_out_last),
      .cube_doppler_done  (cube_doppler_done),
      .pow_wr_valid       (pow_wr_valid),
      .dma_pow_wr_ready   (dma_pow_wr_ready),
      .pow_wr_addr        (pow_wr_addr),
      .pow_wr_beats       (pow_wr_beats),
      .pow_wdata_valid    (pow_wdata_valid),
      .dma_pow_wdata_ready(dma_pow_wdata_ready),
      .pow_wdata          (pow_wdata),
      .pow_row_free       (pow_row_free),
      .pow_doppler_done   (pow_doppler_done),
      .cfar_map_rd_valid  (cfar_map_rd_valid),
      .cfar_map_rd_addr   (cfar_map_rd_addr),
      .pow_map_rd_data    (pow_map_rd_data),
      .pow_busy           (pow_busy)
  );

  // CFAR
  wf_rdr_cfar u_cfar (
      .clk              (cfar_clk),
      .rst_n            (sys_rst_n),
      .seq_desc         (seq_desc),
      .seq_clear        (seq_clear),
      .seq_cfar_start   (seq_cfar_start),
      .cfar_map_rd_valid(cfar_map_rd_valid),
      .cfar_map_rd_addr (cfar_map_rd_addr),
      .pow_map_rd_data  (pow_map_rd_data),
      .cfar_det_valid   (cfar_det_valid),
      .ang_det_ready    (ang_det_ready),
      .cfar_det_r       (cfar_det_r),
      .cfar_det_d       (cfar_det_d),
      .cfar_det_power   (cfar_det_power),
      .cfar_det_margin  (cfar_det_margin),
      .cfar_found       (cfar_found),
      .cfar_done        (cfar_done),
      .cfar_busy        (cfar_busy)
  );

  // Angle
  wf_rdr_ang u_ang (
      .clk              (ang_clk),
      .rst_n            (sys_rst_n),
      .seq_desc         (seq_desc),
      .seq_clear        (seq_clear),
      .seq_cfar_start   (seq_cfar_start),
      .cfar_done        (cfar_done),
      .cfar_det_valid   (cfar_det_valid),
      .ang_det_ready    (ang_det_ready),
      .cfar_det_r       (cfar_det_r),
      .cfar_det_d       (cfar_det_d),
      .cfar_det_power   (cfar_det_power),
      .cfar_det_margin  (cfar_det_margin),
      .ang_cube_rd_valid(ang_cube_rd_valid),
      .ang_cube_rd_r    (ang_cube_rd_r),
      .ang_cube_rd_d    (ang_cube_rd_d),
      .cube_ang_valid   (cube_ang_valid),
      .cube_ang_data    (cube_ang_data),
      .ang_win_valid    (ang_win_valid),
      .ang_win_data     (ang_win_data),
      .ang_win_chan     (ang_win_chan),
      .ang_win_pad      (ang_win_pad),
      .ang_win_tag      (ang_win_tag),
      .fft_out_valid    (fft_out_valid),
      .fft_out_re       (fft_out_re),
      .fft_out_im       (fft_out_im),
      .fft_out_bin      (fft_out_bin),
      .fft_out_tag      (fft_out_tag),
      .fft_out_last     (fft_out_last),
      .ang_wr_valid     (ang_wr_valid),
      .dma_ang_wr_ready (dma_ang_wr_ready),
      .ang_wr_addr      (ang_wr_addr),
      .ang_wdata        (ang_wdata),
      .ang_written      (ang_written),
      .ang_done         (ang_done),
      .ang_busy         (ang_busy)
  );

endmodule
