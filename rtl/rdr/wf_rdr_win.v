// Radar window unit

module wf_rdr_win (
    clk,
    rst_n,
    seq_desc,
    seq_clear,
    seq_win_load,
    seq_range_start,
    dma_rd_data_valid,
    dma_rd_data,
    dma_rd_data_dest,
    dma_rd_data_last,
    win_rd_data_ready,
    win_load_done,
    cube_dop_valid,
    cube_dop_data,
    cube_dop_k,
    cube_dop_tag,
    ang_win_valid,
    ang_win_data,
    ang_win_chan,
    ang_win_pad,
    ang_win_tag,
    win_fft_valid,
    win_fft_re,
    win_fft_im,
    win_fft_tag,
    win_sat_count,
    win_busy
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES_PER_BEAT = 4;
  localparam [RDR_LOG2_W-1:0] LOG2_NMAX_CODE = RDR_LOG2_NMAX[RDR_LOG2_W-1:0];
  localparam integer RANGE_WORDS = (1 << RDR_LOG2_NMAX) / ENTRIES_PER_BEAT;
  localparam integer RANGE_ADDR_W = RDR_LOG2_NMAX - 2;
  localparam integer DOPPLER_WORDS = (1 << RDR_LOG2_DMAX) / ENTRIES_PER_BEAT;
  localparam integer DOPPLER_ADDR_W = RDR_LOG2_DMAX - 2;
  localparam integer LOAD_W = RANGE_ADDR_W + 1;
  localparam integer COEF_W = RDR_PART_W + 1;
  localparam integer PRODUCT_W = RDR_PART_W + COEF_W;
  localparam integer ACC_W = PRODUCT_W + 1;
  localparam integer ROUND_SHIFT = 15;
  localparam signed [ACC_W-1:0] ROUND = 1 <<< (ROUND_SHIFT - 1);
  localparam signed [ACC_W-ROUND_SHIFT-1:0] PART_MAX = 32767;
  localparam signed [ACC_W-ROUND_SHIFT-1:0] PART_MIN = -32768;

  input wire clk;
  input wire rst_n;
  input wire [RDR_DESC_W-1:0] seq_desc;
  input wire seq_clear;
  input wire seq_win_load;
  input wire seq_range_start;
  input wire dma_rd_data_valid;
  input wire [RDR_AXI_DATA_W-1:0] dma_rd_data;
  input wire [1:0] dma_rd_data_dest;
  input wire dma_rd_data_last;
  output wire win_rd_data_ready;
  output reg win_load_done;
  input wire cube_dop_valid;
  input wire [RDR_SAMPLE_W-1:0] cube_dop_data;
  input wire [RDR_CHIRP_W-1:0] cube_dop_k;
  input wire [RDR_TAG_W-1:0] cube_dop_tag;
  input wire ang_win_valid;
  input wire [RDR_SAMPLE_W-1:0] ang_win_data;
  input wire [RDR_CHAN_W-1:0] ang_win_chan;
  input wire ang_win_pad;
  input wire [RDR_TAG_W-1:0] ang_win_tag;
  output reg win_fft_valid;
  output reg [RDR_PART_W-1:0] win_fft_re;
  output reg [RDR_PART_W-1:0] win_fft_im;
  output reg [RDR_TAG_W-1:0] win_fft_tag;
  output reg [RDR_WIN_SAT_W-1:0] win_sat_count;
  output wire win_busy;

  // Round the top part of a sum and saturate it
  function automatic [RDR_PART_W:0] round_part(input signed [ACC_W-ROUND_SHIFT-1:0] shifted);
    begin
      if (shifted > PART_MAX) round_part = {1'b1, PART_MAX[RDR_PART_W-1:0]};
      else if (shifted < PART_MIN) round_part = {1'b1, PART_MIN[RDR_PART_W-1:0]};
      else round_part = {1'b0, shifted[RDR_PART_W-1:0]};
    end
  endfunction

  // Frame shape and calibration
  wire [RDR_LOG2_W-1:0] desc_log2n = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2N_LSB+:RDR_LOG2_W];
  wire [RDR_LOG2_W-1:0] desc_log2d = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W];
  wire [RDR_SHAPE_C_W-1:0] desc_chans = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W];
  wire desc_cplx = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_CPLX_BIT];
  wire [RDR_CMAX*RDR_SAMPLE_W-1:0] desc_cals = seq_desc[32*RDR_W_CAL0+:RDR_CMAX*RDR_SAMPLE_W];
  wire [RDR_SAMPLE_W-1:0] desc_cal = desc_cals[RDR_SAMPLE_W*ang_win_chan+:RDR_SAMPLE_W];

  wire [RDR_BIN_W-1:0] range_last = {RDR_BIN_W{1'b1}} >> (LOG2_NMAX_CODE - desc_log2n);
  wire [LOAD_W-1:0] range_words = {{(LOAD_W - 1) {1'b0}}, 1'b1} << (desc_log2n - 4'd2);
  wire [LOAD_W-1:0] doppler_words = {{(LOAD_W - 1) {1'b0}}, 1'b1} << (desc_log2d - 4'd2);
  wire [RDR_SHAPE_C_W-1:0] chan_last = desc_chans - 1'b1;

  // The command boundaries are implied by the counts, so the last flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = dma_rd_data_last;
  /* verilator lint_on UNUSEDSIGNAL */

  reg load_active;
  reg [LOAD_W-1:0] load_count;
  reg [RDR_AXI_DATA_W-1:0] doppler_table[0:DOPPLER_WORDS-1];

  reg beat_valid;
  reg [1:0] beat_sub;
  reg [RDR_AXI_DATA_W-1:0] beat_data;
  reg [RDR_BIN_W-1:0] range_n;
  reg [RDR_CHAN_W-1:0] range_c;
  reg [RDR_CHIRP_W-1:0] range_k;

  wire [1:0] beat_sub_last = desc_cplx ? 2'd1 : 2'd3;
  wire beat_drained = !beat_valid || (beat_sub == beat_sub_last);
  wire table_beat = dma_rd_data_valid && (dma_rd_data_dest == RDR_DEST_WIN);
  wire adc_beat = dma_rd_data_valid && (dma_rd_data_dest == RDR_DEST_ADC) && beat_drained;
  wire load_range = load_active && table_beat && (load_count < range_words);
  wire load_doppler = load_active && table_beat && !(load_count < range_words);
  wire load_last = load_active && table_beat && (load_count == range_words + doppler_words - 1'b1);
  wire [DOPPLER_ADDR_W-1:0] doppler_index = load_count[DOPPLER_ADDR_W-1:0] -
      range_words[DOPPLER_ADDR_W-1:0];

  assign win_rd_data_ready = beat_drained;

  // Load both window tables from consecutive beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active <= 1'b0;
      load_count <= {LOAD_W{1'b0}};
      win_load_done <= 1'b0;
    end else if (seq_clear) begin
      load_active <= 1'b0;
      load_count <= {LOAD_W{1'b0}};
      win_load_done <= 1'b0;
    end else begin
      win_load_done <= load_last;
      if (seq_win_load) begin
        load_active <= 1'b1;
        load_count  <= {LOAD_W{1'b0}};
      end else if (load_active && table_beat) begin
        load_count <= load_count + 1'b1;
        if (load_last) load_active <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_doppler) doppler_table[doppler_index] <= dma_rd_data;
  end

  // Unpack ADC beats, one sample per cycle
  wire range_emit = beat_valid;
  wire range_n_last = (range_n == range_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_sub <= 2'd0;
      range_n <= {RDR_BIN_W{1'b0}};
      range_c <= {RDR_CHAN_W{1'b0}};
      range_k <= {RDR_CHIRP_W{1'b0}};
    end else if (seq_clear) begin
      beat_valid <= 1'b0;
      beat_sub <= 2'd0;
      range_n <= {RDR_BIN_W{1'b0}};
      range_c <= {RDR_CHAN_W{1'b0}};
      range_k <= {RDR_CHIRP_W{1'b0}};
    end else begin
      if (adc_beat) begin
        beat_valid <= 1'b1;
        beat_sub   <= 2'd0;
      end else if (beat_valid) begin
        beat_valid <= !beat_drained;
        beat_sub   <= beat_sub + 1'b1;
      end
      if (seq_range_start) begin
        range_n <= {RDR_BIN_W{1'b0}};
        range_c <= {RDR_CHAN_W{1'b0}};
        range_k <= {RDR_CHIRP_W{1'b0}};
      end else if (range_emit) begin
        range_n <= range_n_last ? {RDR_BIN_W{1'b0}} : range_n + 1'b1;
        if (range_n_last) begin
          range_c <= ({1'b0, range_c} == chan_last) ? {RDR_CHAN_W{1'b0}} : range_c + 1'b1;
          if ({1'b0, range_c} == chan_last) range_k <= range_k + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (adc_beat) beat_data <= dma_rd_data;
  end

  // Range table on a one-port macro, written by the load and read by the range pass
  wire [RDR_AXI_DATA_W-1:0] range_word;

  wf_sram_sp #(
      .DEPTH (RANGE_WORDS),
      .ADDR_W(RANGE_ADDR_W),
      .WIDTH (RDR_AXI_DATA_W)
  ) u_range_table (
      .clk (clk),
      .men (load_range || range_emit),
      .wen (load_range),
      .ren (range_emit && !load_range),
      .addr(load_range ? load_count[RANGE_ADDR_W-1:0] : range_n[RDR_BIN_W-1:2]),
      .din (dma_rd_data),
      .dout(range_word)
  );

  // Pick the sample and its coefficients
  reg win_valid_s1;
  reg win_range_s1;
  reg [1:0] win_entry_s1;
  reg [RDR_PART_W-1:0] win_re_s1;
  reg [RDR_PART_W-1:0] win_im_s1;
  reg [COEF_W-1:0] win_c0_s1;
  reg [COEF_W-1:0] win_c1_s1;
  reg [RDR_TAG_W-1:0] win_tag_s1;

  wire [RDR_PART_W-1:0] beat_real = beat_data[RDR_PART_W*beat_sub+:RDR_PART_W];
  wire [RDR_SAMPLE_W-1:0] beat_complex = beat_data[RDR_SAMPLE_W*beat_sub[0]+:RDR_SAMPLE_W];
  wire [RDR_AXI_DATA_W-1:0] doppler_word = doppler_table[cube_dop_k[RDR_CHIRP_W-1:2]];
  wire [RDR_PART_W-1:0] doppler_entry = doppler_word[RDR_PART_W*cube_dop_k[1:0]+:RDR_PART_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s1 <= 1'b0;
    end else if (seq_clear) begin
      win_valid_s1 <= 1'b0;
    end else begin
      win_valid_s1 <= range_emit || cube_dop_valid || ang_win_valid;
    end
  end

  always @(posedge clk) begin
    win_range_s1 <= range_emit;
    if (range_emit) begin
      win_entry_s1 <= range_n[1:0];
      win_re_s1 <= desc_cplx ? beat_complex[RDR_PART_W-1:0] : beat_real;
      win_im_s1 <= desc_cplx ? beat_complex[RDR_SAMPLE_W-1:RDR_PART_W] : {RDR_PART_W{1'b0}};
      win_c0_s1 <= {COEF_W{1'b0}};
      win_c1_s1 <= {COEF_W{1'b0}};
      win_tag_s1 <= {2'b00, range_k, 6'b000000, range_c};
    end else if (cube_dop_valid) begin
      win_re_s1  <= cube_dop_data[RDR_PART_W-1:0];
      win_im_s1  <= cube_dop_data[RDR_SAMPLE_W-1:RDR_PART_W];
      win_c0_s1  <= {1'b0, doppler_entry};
      win_c1_s1  <= {COEF_W{1'b0}};
      win_tag_s1 <= cube_dop_tag;
    end else if (ang_win_valid) begin
      win_re_s1  <= ang_win_pad ? {RDR_PART_W{1'b0}} : ang_win_data[RDR_PART_W-1:0];
      win_im_s1  <= ang_win_pad ? {RDR_PART_W{1'b0}} : ang_win_data[RDR_SAMPLE_W-1:RDR_PART_W];
      win_c0_s1  <= {desc_cal[RDR_PART_W-1], desc_cal[RDR_PART_W-1:0]};
      win_c1_s1  <= {desc_cal[RDR_SAMPLE_W-1], desc_cal[RDR_SAMPLE_W-1:RDR_PART_W]};
      win_tag_s1 <= ang_win_tag;
    end
  end

  // Take the range entry from the macro word
  reg win_valid_s2;
  reg [RDR_PART_W-1:0] win_re_s2;
  reg [RDR_PART_W-1:0] win_im_s2;
  reg [COEF_W-1:0] win_c0_s2;
  reg [COEF_W-1:0] win_c1_s2;
  reg [RDR_TAG_W-1:0] win_tag_s2;

  wire [RDR_PART_W-1:0] range_entry = range_word[RDR_PART_W*win_entry_s1+:RDR_PART_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s2 <= 1'b0;
    end else if (seq_clear) begin
      win_valid_s2 <= 1'b0;
    end else begin
      win_valid_s2 <= win_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (win_valid_s1) begin
      win_re_s2  <= win_re_s1;
      win_im_s2  <= win_im_s1;
      win_c0_s2  <= win_range_s1 ? {1'b0, range_entry} : win_c0_s1;
      win_c1_s2  <= win_c1_s1;
      win_tag_s2 <= win_tag_s1;
    end
  end

  // Multiply, treating a window as a calibration with an imaginary part of 0
  reg win_valid_s3;
  reg signed [PRODUCT_W-1:0] win_rr_s3;
  reg signed [PRODUCT_W-1:0] win_ii_s3;
  reg signed [PRODUCT_W-1:0] win_ri_s3;
  reg signed [PRODUCT_W-1:0] win_ir_s3;
  reg [RDR_TAG_W-1:0] win_tag_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s3 <= 1'b0;
    end else if (seq_clear) begin
      win_valid_s3 <= 1'b0;
    end else begin
      win_valid_s3 <= win_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (win_valid_s2) begin
      win_rr_s3  <= $signed(win_re_s2) * $signed(win_c0_s2);
      win_ii_s3  <= $signed(win_im_s2) * $signed(win_c1_s2);
      win_ri_s3  <= $signed(win_re_s2) * $signed(win_c1_s2);
      win_ir_s3  <= $signed(win_im_s2) * $signed(win_c0_s2);
      win_tag_s3 <= win_tag_s2;
    end
  end

  // Sum, round and saturate
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] win_sum_re = {win_rr_s3[PRODUCT_W-1], win_rr_s3} -
      {win_ii_s3[PRODUCT_W-1], win_ii_s3} + ROUND;
  wire signed [ACC_W-1:0] win_sum_im = {win_ri_s3[PRODUCT_W-1], win_ri_s3} +
      {win_ir_s3[PRODUCT_W-1], win_ir_s3} + ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDR_PART_W:0] win_out_re = round_part(win_sum_re[ACC_W-1:ROUND_SHIFT]);
  wire [RDR_PART_W:0] win_out_im = round_part(win_sum_im[ACC_W-1:ROUND_SHIFT]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_fft_valid <= 1'b0;
      win_sat_count <= {RDR_WIN_SAT_W{1'b0}};
    end else if (seq_clear) begin
      win_fft_valid <= 1'b0;
      win_sat_count <= {RDR_WIN_SAT_W{1'b0}};
    end else begin
      win_fft_valid <= win_valid_s3;
      win_sat_count <= win_valid_s3 ?
          {1'b0, win_out_re[RDR_PART_W]} + {1'b0, win_out_im[RDR_PART_W]} : {RDR_WIN_SAT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (win_valid_s3) begin
      win_fft_re  <= win_out_re[RDR_PART_W-1:0];
      win_fft_im  <= win_out_im[RDR_PART_W-1:0];
      win_fft_tag <= win_tag_s3;
    end
  end

  assign win_busy = load_active || win_load_done || beat_valid || win_valid_s1 || win_valid_s2 ||
      win_valid_s3 || win_fft_valid || (win_sat_count != {RDR_WIN_SAT_W{1'b0}});

endmodule
