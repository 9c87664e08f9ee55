// Radar power and map unit

module wf_rdr_pow (
    clk,
    rst_n,
    seq_desc,
    seq_doppler_start,
    seq_clear,
    fft_out_valid,
    fft_out_re,
    fft_out_im,
    fft_out_bin,
    fft_out_tag,
    fft_out_last,
    cube_doppler_done,
    pow_wr_valid,
    dma_pow_wr_ready,
    pow_wr_addr,
    pow_wr_beats,
    pow_wdata_valid,
    dma_pow_wdata_ready,
    pow_wdata,
    pow_row_free,
    pow_doppler_done,
    cfar_map_rd_valid,
    cfar_map_rd_addr,
    pow_map_rd_data,
    pow_busy
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SQUARE_W = 31;
  localparam integer LEVEL_W = RDR_LEVEL_W + 2;
  localparam integer PARTIAL_DEPTH = 1 << RDR_LOG2_DMAX;
  localparam integer LOG_DELAY = 3;
  localparam signed [LEVEL_W-1:0] INT8_MAX = 127;
  localparam signed [LEVEL_W-1:0] INT8_MIN = -128;
  localparam signed [LEVEL_W-1:0] INT16_MAX = 32767;
  localparam signed [LEVEL_W-1:0] INT16_MIN = -32768;

  input wire clk;
  input wire rst_n;
  input wire [RDR_DESC_W-1:0] seq_desc;
  input wire seq_doppler_start;
  input wire seq_clear;
  input wire fft_out_valid;
  input wire [RDR_PART_W-1:0] fft_out_re;
  input wire [RDR_PART_W-1:0] fft_out_im;
  input wire [RDR_BIN_W-1:0] fft_out_bin;
  input wire [RDR_TAG_W-1:0] fft_out_tag;
  input wire fft_out_last;
  input wire cube_doppler_done;
  output wire pow_wr_valid;
  input wire dma_pow_wr_ready;
  output wire [RDR_AXI_ADDR_W-1:0] pow_wr_addr;
  output wire [RDR_CMD_BEATS_W-1:0] pow_wr_beats;
  output wire pow_wdata_valid;
  input wire dma_pow_wdata_ready;
  output wire [RDR_AXI_DATA_W-1:0] pow_wdata;
  output wire pow_row_free;
  output reg pow_doppler_done;
  input wire cfar_map_rd_valid;
  input wire [RDR_MAP_ADDR_W-1:0] cfar_map_rd_addr;
  output wire [RDR_LOG_W-1:0] pow_map_rd_data;
  output wire pow_busy;

  integer stage;

  // Frame configuration
  wire [RDR_LOG2_W-1:0] cfg_log2d = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W];
  wire [RDR_SHAPE_C_W-1:0] cfg_chans = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W];
  wire cfg_map16 = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_MAP16_BIT];
  wire cfg_perchan = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_PERCHAN_BIT];
  wire cfg_centre = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_CENTRE_BIT];
  wire [RDR_MAP_SHIFT_W-1:0] cfg_shift =
      seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_SHIFT_LSB+:RDR_MAP_SHIFT_W];
  wire [RDR_LEVEL_W-1:0] cfg_offset =
      seq_desc[32*RDR_W_MAP_LEVEL+RDR_LEVEL_OFFSET_LSB+:RDR_LEVEL_W];
  wire [RDR_CHAN_W-1:0] cfg_last_chan = cfg_chans[RDR_CHAN_W-1:0] - 1'b1;
  wire [RDR_DOPPLER_W:0] cfg_depth = {{RDR_DOPPLER_W{1'b0}}, 1'b1} << cfg_log2d;
  wire [RDR_DOPPLER_W-1:0] cfg_centre_flip =
      cfg_centre ? cfg_depth[RDR_DOPPLER_W:1] : {RDR_DOPPLER_W{1'b0}};

  // Pass state
  reg pow_active;
  reg pow_cube_done;
  wire rows_all_sent;
  wire rows_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_active       <= 1'b0;
      pow_cube_done    <= 1'b0;
      pow_doppler_done <= 1'b0;
    end else if (seq_clear) begin
      pow_active       <= 1'b0;
      pow_cube_done    <= 1'b0;
      pow_doppler_done <= 1'b0;
    end else begin
      pow_doppler_done <= 1'b0;
      if (seq_doppler_start) begin
        pow_active    <= 1'b1;
        pow_cube_done <= 1'b0;
      end else if (pow_active && pow_cube_done && rows_all_sent) begin
        pow_active       <= 1'b0;
        pow_doppler_done <= 1'b1;
      end
      if (pow_active && cube_doppler_done) pow_cube_done <= 1'b1;
    end
  end

  // Pipeline valid flags
  reg pow_valid_s1;
  reg pow_valid_s2;
  reg pow_valid_s3;
  reg pow_valid_s4;
  reg [LOG_DELAY-1:0] pow_valid_log;
  reg pow_valid_s8;
  reg pow_row_done_s8;
  reg pow_row_done_s9;

  // Sample fields along the pipeline
  reg [RDR_PART_W-1:0] pow_re_s1;
  reg [RDR_PART_W-1:0] pow_im_s1;
  reg [RDR_DOPPLER_W-1:0] pow_bin_s[1:8];
  reg [RDR_CHAN_W-1:0] pow_chan_s[1:8];
  reg [RDR_RANGE_W-1:0] pow_row_s[1:8];
  reg pow_last_s[1:8];
  reg [SQUARE_W-1:0] pow_square_re_s2;
  reg [SQUARE_W-1:0] pow_square_im_s2;
  reg [RDR_POWER_W-1:0] pow_power_s3;
  reg [RDR_SUM_W-1:0] pow_sum_s4;
  reg [RDR_SUM_W-1:0] pow_single_s4;
  reg [RDR_SUM_W-1:0] pow_partial[0:PARTIAL_DEPTH-1];
  wire [RDR_LOG_W-1:0] pow_sum_log_s7;
  wire [RDR_LOG_W-1:0] pow_single_log_s7;
  reg [RDR_LOG_W-1:0] pow_value_s8;
  reg [RDR_CHAN_W-1:0] pow_lane_s8;
  reg pow_lane_write_s8;

  wire pow_take = fft_out_valid && pow_active;
  wire pow_first_chan_s3 = (pow_chan_s[3] == {RDR_CHAN_W{1'b0}});
  wire pow_last_chan_s3 = (pow_chan_s[3] == cfg_last_chan);
  wire pow_last_chan_s7 = (pow_chan_s[7] == cfg_last_chan);
  wire pow_valid_s7 = pow_valid_log[LOG_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_valid_s1    <= 1'b0;
      pow_valid_s2    <= 1'b0;
      pow_valid_s3    <= 1'b0;
      pow_valid_s4    <= 1'b0;
      pow_valid_log   <= {LOG_DELAY{1'b0}};
      pow_valid_s8    <= 1'b0;
      pow_row_done_s8 <= 1'b0;
      pow_row_done_s9 <= 1'b0;
    end else if (seq_clear) begin
      pow_valid_s1    <= 1'b0;
      pow_valid_s2    <= 1'b0;
      pow_valid_s3    <= 1'b0;
      pow_valid_s4    <= 1'b0;
      pow_valid_log   <= {LOG_DELAY{1'b0}};
      pow_valid_s8    <= 1'b0;
      pow_row_done_s8 <= 1'b0;
      pow_row_done_s9 <= 1'b0;
    end else begin
      pow_valid_s1    <= pow_take;
      pow_valid_s2    <= pow_valid_s1;
      pow_valid_s3    <= pow_valid_s2;
      pow_valid_s4    <= pow_valid_s3;
      pow_valid_log   <= {pow_valid_log[LOG_DELAY-2:0], pow_valid_s4};
      pow_valid_s8    <= pow_valid_s7;
      pow_row_done_s8 <= pow_valid_s7 && pow_last_s[7] && pow_last_chan_s7;
      pow_row_done_s9 <= pow_row_done_s8;
    end
  end

  // Carry the sample position
  always @(posedge clk) begin
    pow_re_s1    <= fft_out_re;
    pow_im_s1    <= fft_out_im;
    pow_bin_s[1] <= fft_out_bin[RDR_DOPPLER_W-1:0];
    pow_chan_s[1] <= fft_out_tag[RDR_CHAN_W-1:0];
    pow_row_s[1] <= fft_out_tag[RDR_TAG_W-1-:RDR_RANGE_W];
    pow_last_s[1] <= fft_out_last;
    for (stage = 2; stage <= 8; stage = stage + 1) begin
      pow_bin_s[stage]  <= pow_bin_s[stage-1];
      pow_chan_s[stage] <= pow_chan_s[stage-1];
      pow_row_s[stage]  <= pow_row_s[stage-1];
      pow_last_s[stage] <= pow_last_s[stage-1];
    end
  end

  // Square the parts
  wire signed [  RDR_PART_W-1:0] pow_re_signed_s1 = pow_re_s1;
  wire signed [  RDR_PART_W-1:0] pow_im_signed_s1 = pow_im_s1;
  wire signed [2*RDR_PART_W-1:0] pow_re_product_s1 = pow_re_signed_s1 * pow_re_signed_s1;
  wire signed [2*RDR_PART_W-1:0] pow_im_product_s1 = pow_im_signed_s1 * pow_im_signed_s1;

  always @(posedge clk) begin
    pow_square_re_s2 <= pow_re_product_s1[SQUARE_W-1:0];
    pow_square_im_s2 <= pow_im_product_s1[SQUARE_W-1:0];
    pow_power_s3     <= {1'b0, pow_square_re_s2} + {1'b0, pow_square_im_s2};
  end

  // Accumulate over channels. Bin d of the last channel of a range bin always comes D
  // cycles or more before bin d of the next range bin's first channel, so one buffer does.
  wire [RDR_SUM_W-1:0] pow_power_wide_s3 = {{(RDR_SUM_W - RDR_POWER_W) {1'b0}}, pow_power_s3};
  wire [RDR_SUM_W-1:0] pow_partial_s3 =
      pow_first_chan_s3 ? {RDR_SUM_W{1'b0}} : pow_partial[pow_bin_s[3]];
  wire [RDR_SUM_W-1:0] pow_sum_next_s3 = pow_partial_s3 + pow_power_wide_s3;

  always @(posedge clk) begin
    if (pow_valid_s3 && !pow_last_chan_s3) pow_partial[pow_bin_s[3]] <= pow_sum_next_s3;
    pow_sum_s4    <= pow_sum_next_s3;
    pow_single_s4 <= pow_power_wide_s3;
  end

  // Take both logs
  wf_rdr_pow_log2 u_sum_log2 (
      .clk     (clk),
      .log2_in (pow_sum_s4),
      .log2_out(pow_sum_log_s7)
  );

  wf_rdr_pow_log2 u_single_log2 (
      .clk     (clk),
      .log2_in (pow_single_s4),
      .log2_out(pow_single_log_s7)
  );

  // Form the map value
  wire [RDR_LOG_W-1:0] pow_map_log_s7 = cfg_perchan ? pow_single_log_s7 : pow_sum_log_s7;
  wire [RDR_LOG_W-1:0] pow_map_shifted_s7 = pow_map_log_s7 >> cfg_shift;
  wire signed [LEVEL_W-1:0] pow_level_s7 = $signed(
      {2'b00, pow_map_shifted_s7}
  ) + $signed(
      {{2{cfg_offset[RDR_LEVEL_W-1]}}, cfg_offset}
  );
  reg [RDR_LOG_W-1:0] pow_level_sat_s7;

  always @(*) begin
    if (cfg_map16) begin
      if (pow_level_s7 > INT16_MAX) pow_level_sat_s7 = INT16_MAX[RDR_LOG_W-1:0];
      else if (pow_level_s7 < INT16_MIN) pow_level_sat_s7 = INT16_MIN[RDR_LOG_W-1:0];
      else pow_level_sat_s7 = pow_level_s7[RDR_LOG_W-1:0];
    end else begin
      if (pow_level_s7 > INT8_MAX) pow_level_sat_s7 = INT8_MAX[RDR_LOG_W-1:0];
      else if (pow_level_s7 < INT8_MIN) pow_level_sat_s7 = INT8_MIN[RDR_LOG_W-1:0];
      else pow_level_sat_s7 = pow_level_s7[RDR_LOG_W-1:0];
    end
  end

  // Pick the row buffer lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pow_lane_write_s8 <= 1'b0;
    else if (seq_clear) pow_lane_write_s8 <= 1'b0;
    else pow_lane_write_s8 <= pow_valid_s7 && (cfg_perchan || pow_last_chan_s7);
  end

  always @(posedge clk) begin
    pow_value_s8 <= pow_level_sat_s7;
    pow_lane_s8  <= cfg_perchan ? pow_chan_s[7] : {RDR_CHAN_W{1'b0}};
  end

  // Map memory port. Inputs are registered and held between accesses, so the macro sleeps
  // with quiet inputs outside the Doppler and CFAR passes.
  wire map_write_s7 = pow_valid_s7 && pow_last_chan_s7;
  wire [RDR_MAP_ADDR_W-1:0] map_write_addr_s7 =
      ({{(RDR_MAP_ADDR_W - RDR_RANGE_W) {1'b0}}, pow_row_s[7]} << cfg_log2d) |
      {{(RDR_MAP_ADDR_W - RDR_DOPPLER_W) {1'b0}}, pow_bin_s[7]};
  reg map_men;
  reg map_wen;
  reg [RDR_MAP_ADDR_W-1:0] map_addr;
  reg [RDR_LOG_W-1:0] map_din;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_men <= 1'b0;
      map_wen <= 1'b0;
    end else begin
      map_men <= map_write_s7 || cfar_map_rd_valid;
      map_wen <= map_write_s7;
    end
  end

  always @(posedge clk) begin
    if (map_write_s7) begin
      map_addr <= map_write_addr_s7;
      map_din  <= pow_sum_log_s7;
    end else if (cfar_map_rd_valid) begin
      map_addr <= cfar_map_rd_addr;
    end
  end

  // Read on every enabled cycle without a write
  wire map_ren = !map_wen;

  wf_sram_sp #(
      .DEPTH (RDR_MAP_MAX),
      .ADDR_W(RDR_MAP_ADDR_W),
      .WIDTH (RDR_LOG_W)
  ) u_map (
      .clk (clk),
      .men (map_men),
      .wen (map_wen),
      .ren (map_ren),
      .addr(map_addr),
      .din (map_din),
      .dout(pow_map_rd_data)
  );

  // Row buffer and map row writes
  wf_rdr_pow_rows u_rows (
      .clk                (clk),
      .rst_n              (rst_n),
      .rows_clear         (seq_clear || seq_doppler_start),
      .seq_desc           (seq_desc),
      .rows_wr_en         (pow_lane_write_s8),
      .rows_wr_lane       (pow_lane_s8),
      .rows_wr_half       (pow_row_s[8][0]),
      .rows_wr_pixel      (pow_bin_s[8] ^ cfg_centre_flip),
      .rows_wr_value      (pow_value_s8),
      .rows_done          (pow_row_done_s9),
      .pow_wr_valid       (pow_wr_valid),
      .dma_pow_wr_ready   (dma_pow_wr_ready),
      .pow_wr_addr        (pow_wr_addr),
      .pow_wr_beats       (pow_wr_beats),
      .pow_wdata_valid    (pow_wdata_valid),
      .dma_pow_wdata_ready(dma_pow_wdata_ready),
      .pow_wdata          (pow_wdata),
      .pow_row_free       (pow_row_free),
      .rows_all_sent      (rows_all_sent),
      .rows_busy          (rows_busy)
  );

  // Fields the unit does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{
    fft_out_bin[RDR_BIN_W-1:RDR_DOPPLER_W],
    fft_out_tag[RDR_TAG_W-RDR_RANGE_W-1:RDR_CHAN_W],
    cfg_chans[RDR_SHAPE_C_W-1],
    cfg_depth[0],
    pow_re_product_s1[2*RDR_PART_W-1],
    pow_im_product_s1[2*RDR_PART_W-1]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign pow_busy =
      pow_active || pow_doppler_done || rows_busy || pow_valid_s1 || pow_valid_s2 || pow_valid_s3 ||
      pow_valid_s4 || (pow_valid_log != {LOG_DELAY{1'b0}}) || pow_valid_s8 || pow_row_done_s9 ||
      pow_row_free || map_men;

endmodule
