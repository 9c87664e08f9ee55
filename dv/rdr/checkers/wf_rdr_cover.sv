// Radar test plan cover points

module wf_rdr_cover (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] seq_pass,
    input logic         seq_ev_error,
    input logic         seq_ev_abort,
    input logic [  7:0] seq_err_code,
    input logic [  2:0] seq_err_pass,
    input logic         reg_push,
    input logic         push_refused,
    input logic         push_block,
    input logic         drain,
    input logic         reg_block,
    input logic [  1:0] qlevel,
    input logic         chirp_tick,
    input logic [ 15:0] credit_debt,
    input logic         credit_ovf,
    input logic [639:0] seq_desc,
    input logic         seq_doppler_start,
    input logic         seq_cfar_start,
    input logic [  3:0] seq_fft_log2m,
    input logic         dop_wait_credit,
    input logic         fft_partial,
    input logic         win_fft_valid,
    input logic         peak_reject,
    input logic         cfar_done,
    input logic [ 15:0] cfar_found,
    input logic [ 31:0] araddr,
    input logic [  7:0] arlen,
    input logic         arvalid,
    input logic         arready,
    input logic         rlast,
    input logic         rvalid,
    input logic         rready,
    input logic         awvalid,
    input logic         awready,
    input logic         bvalid,
    input logic         bready
);

  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"

  localparam int PageBytes = 4096;

  // Descriptor fields of the running frame
  wire [2:0] desc_c = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W];
  wire desc_map16 = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_MAP16_BIT];
  wire desc_perchan = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_PERCHAN_BIT];
  wire desc_centre = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_CENTRE_BIT];
  wire [1:0] desc_dir = seq_desc[32*RDR_W_CFAR+RDR_CFAR_DIR_LSB+:2];
  wire [1:0] desc_mode = seq_desc[32*RDR_W_CFAR+RDR_CFAR_MODE_LSB+:2];
  wire [RDR_DET_MAX_W-1:0] desc_maxdet = seq_desc[32*RDR_W_DET_MAX+:RDR_DET_MAX_W];

  // Aborts and AXI errors by pass. Verilator merges the points of a generate loop into one
  // counter, so every point is written out.
  wire abort = seq_ev_abort;

  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) abort && seq_err_pass == RDR_PASS_NONE);
  c_abort_window :
  cover property (@(posedge clk) disable iff (!rst_n) abort && seq_err_pass == RDR_PASS_WIN);
  c_abort_range :
  cover property (@(posedge clk) disable iff (!rst_n) abort && seq_err_pass == RDR_PASS_RANGE);
  c_abort_doppler :
  cover property (@(posedge clk) disable iff (!rst_n) abort && seq_err_pass == RDR_PASS_DOPPLER);
  c_abort_cfar :
  cover property (@(posedge clk) disable iff (!rst_n) abort && seq_err_pass == RDR_PASS_CFAR);
  c_abort_status :
  cover property (@(posedge clk) disable iff (!rst_n) abort && seq_err_pass == RDR_PASS_STATUS);

  c_rd_err_window :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_ev_error && seq_err_code == RDR_ERR_RD && seq_err_pass == RDR_PASS_WIN);
  c_rd_err_range :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_ev_error && seq_err_code == RDR_ERR_RD && seq_err_pass == RDR_PASS_RANGE);
  c_rd_err_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_ev_error && seq_err_code == RDR_ERR_RD && seq_err_pass == RDR_PASS_NONE);
  c_wr_err_doppler :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_ev_error && seq_err_code == RDR_ERR_WR && seq_err_pass == RDR_PASS_DOPPLER);
  c_wr_err_cfar :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_ev_error && seq_err_code == RDR_ERR_WR && seq_err_pass == RDR_PASS_CFAR);
  c_wr_err_status :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_ev_error && seq_err_code == RDR_ERR_WR && seq_err_pass == RDR_PASS_STATUS);

  // Descriptor check codes
  wire [7:0] code = seq_ev_error ? seq_err_code : RDR_ERR_NONE;

  c_bad_n :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_BAD_N);
  c_bad_d :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_BAD_D);
  c_bad_c :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_BAD_C);
  c_bad_rb :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_BAD_RB);
  c_cube :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_CUBE);
  c_map :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_MAP);
  c_bad_na :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_BAD_NA);
  c_align :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_ALIGN);
  c_map_pitch :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_MAP_PITCH);
  c_cfar_cfg :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_CFAR_CFG);
  c_cfar_line :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_CFAR_LINE);
  c_det_max :
  cover property (@(posedge clk) disable iff (!rst_n) code == RDR_ERR_DET_MAX);

  // Queue and push refusals
  c_refuse_full :
  cover property (@(posedge clk) disable iff (!rst_n) reg_push && push_refused && !push_block);
  c_refuse_drain :
  cover property (@(posedge clk) disable iff (!rst_n) reg_push && push_refused && drain);
  c_refuse_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
                  reg_push && push_refused && reg_block && !drain);
  c_two_queued :
  cover property (@(posedge clk) disable iff (!rst_n) qlevel == 2'd2);

  // Chirp credits
  c_debt_paid :
  cover property (@(posedge clk) disable iff (!rst_n) chirp_tick && credit_debt != 16'd0);
  c_credit_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) credit_ovf);

  // Stream stalls and size changes
  c_doppler_row_wait :
  cover property (@(posedge clk) disable iff (!rst_n) dop_wait_credit);
  c_fft_input_gap :
  cover property (@(posedge clk) disable iff (!rst_n) fft_partial && !win_fft_valid);

  logic [3:0] log2m_last;
  logic log2m_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2m_last <= '0;
      log2m_seen <= 1'b0;
    end else if (win_fft_valid) begin
      log2m_last <= seq_fft_log2m;
      log2m_seen <= 1'b1;
    end
  end

  c_size_change :
  cover property (@(posedge clk) disable iff (!rst_n)
                  win_fft_valid && log2m_seen && seq_fft_log2m != log2m_last);

  // Map formats
  wire perchan = seq_doppler_start && desc_perchan;

  c_perchan_c2 :
  cover property (@(posedge clk) disable iff (!rst_n) perchan && desc_c == 3'd2);
  c_perchan_c3 :
  cover property (@(posedge clk) disable iff (!rst_n) perchan && desc_c == 3'd3);
  c_perchan_c4 :
  cover property (@(posedge clk) disable iff (!rst_n) perchan && desc_c == 3'd4);

  c_map8 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_doppler_start && !desc_map16);
  c_map16 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_doppler_start && desc_map16);
  c_centre :
  cover property (@(posedge clk) disable iff (!rst_n) seq_doppler_start && desc_centre);

  // CFAR settings
  c_dir_range :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfar_start && desc_dir == RDR_DIR_RANGE);
  c_dir_doppler :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_cfar_start && desc_dir == RDR_DIR_DOPPLER);
  c_dir_both :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfar_start && desc_dir == RDR_DIR_BOTH);
  c_mode_ca :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfar_start && desc_mode == RDR_MODE_CA);
  c_mode_go :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfar_start && desc_mode == RDR_MODE_GO);
  c_mode_so :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfar_start && desc_mode == RDR_MODE_SO);

  c_peak_reject :
  cover property (@(posedge clk) disable iff (!rst_n) peak_reject);
  c_det_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cfar_done && cfar_found > 16'(desc_maxdet));

  // Outstanding bursts at the AXI ports
  int read_bursts, write_bursts;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;
  wire aw_fire = awvalid && awready;
  wire b_fire = bvalid && bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bursts  <= 0;
      write_bursts <= 0;
    end else begin
      read_bursts  <= read_bursts + int'(ar_fire) - int'(r_fire && rlast);
      write_bursts <= write_bursts + int'(aw_fire) - int'(b_fire);
    end
  end

  c_read_bursts_8 :
  cover property (@(posedge clk) disable iff (!rst_n) read_bursts == RDR_OUTSTANDING);
  c_write_bursts_8 :
  cover property (@(posedge clk) disable iff (!rst_n) write_bursts == RDR_OUTSTANDING);

  // A read burst cut at a page end, followed by the burst that starts there
  logic [31:0] read_page_end;
  logic read_cut;
  wire [31:0] ar_end = araddr + (32'(arlen) + 1) * RDR_BEAT_BYTES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_page_end <= '0;
      read_cut      <= 1'b0;
    end else if (ar_fire) begin
      read_page_end <= ar_end;
      read_cut      <= (ar_end % PageBytes == 0) && (int'(arlen) + 1 < RDR_BURST_MAX);
    end
  end

  c_read_page_split :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ar_fire && read_cut && araddr == read_page_end);

  // Reset in each pass. The pass is sampled from flops that the reset does not clear, and
  // the points are judged while the reset is asserted, so they carry no disable iff.
  logic [2:0] pass_before_reset;
  logic running = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      pass_before_reset <= seq_pass;
      running <= 1'b1;
    end
  end

  wire in_reset = !rst_n && running;

  c_reset_window :
  cover property (@(posedge clk) in_reset && pass_before_reset == RDR_PASS_WIN);
  c_reset_range :
  cover property (@(posedge clk) in_reset && pass_before_reset == RDR_PASS_RANGE);
  c_reset_doppler :
  cover property (@(posedge clk) in_reset && pass_before_reset == RDR_PASS_DOPPLER);
  c_reset_cfar :
  cover property (@(posedge clk) in_reset && pass_before_reset == RDR_PASS_CFAR);
  c_reset_status :
  cover property (@(posedge clk) in_reset && pass_before_reset == RDR_PASS_STATUS);

endmodule

bind wf_rdr_top wf_rdr_cover u_cover (
    .clk              (clk),
    .rst_n            (sys_rst_n),
    .seq_pass         (seq_pass),
    .seq_ev_error     (seq_ev_error),
    .seq_ev_abort     (seq_ev_abort),
    .seq_err_code     (seq_err_code),
    .seq_err_pass     (seq_err_pass),
    .reg_push         (reg_push),
    .push_refused     (seq_push_refused),
    .push_block       (u_seq.push_block),
    .drain            (seq_drain),
    .reg_block        (reg_block),
    .qlevel           (seq_qlevel),
    .chirp_tick       (chirp_tick),
    .credit_debt      (seq_credit_debt),
    .credit_ovf       (u_seq.u_credit.credit_ovf),
    .seq_desc         (seq_desc),
    .seq_doppler_start(seq_doppler_start),
    .seq_cfar_start   (seq_cfar_start),
    .seq_fft_log2m    (seq_fft_log2m),
    .dop_wait_credit  (u_cube.dop_active && u_cube.dop_bin_start && u_cube.dop_credits == 2'd0),
    .fft_partial      (u_fft.fft_partial),
    .win_fft_valid    (win_fft_valid),
    .peak_reject      ((u_cfar.u_win.kind_s2 == 2'd1 || u_cfar.u_win.kind_s2 == 2'd2) &&
                       u_cfar.u_win.cfg_peak && !u_cfar.u_win.peak_ok_s2 &&
                       ({2'b00, u_cfar.u_win.value_s2} >= u_cfar.u_win.level_s2)),
    .cfar_done        (cfar_done),
    .cfar_found       (cfar_found),
    .araddr           (araddr),
    .arlen            (arlen),
    .arvalid          (arvalid),
    .arready          (arready),
    .rlast            (rlast),
    .rvalid           (rvalid),
    .rready           (rready),
    .awvalid          (awvalid),
    .awready          (awready),
    .bvalid           (bvalid),
    .bready           (bready)
);
