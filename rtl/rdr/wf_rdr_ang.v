// Radar angle unit

module wf_rdr_ang (
    clk,
    rst_n,
    seq_desc,
    seq_cfar_start,
    seq_clear,
    cfar_det_valid,
    ang_det_ready,
    cfar_det_r,
    cfar_det_d,
    cfar_det_power,
    cfar_det_margin,
    cfar_done,
    ang_cube_rd_valid,
    ang_cube_rd_r,
    ang_cube_rd_d,
    cube_ang_valid,
    cube_ang_data,
    ang_win_valid,
    ang_win_data,
    ang_win_chan,
    ang_win_pad,
    ang_win_tag,
    fft_out_valid,
    fft_out_re,
    fft_out_im,
    fft_out_bin,
    fft_out_tag,
    fft_out_last,
    ang_wr_valid,
    dma_ang_wr_ready,
    ang_wr_addr,
    ang_wdata,
    ang_written,
    ang_done,
    ang_busy
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_DEPTH = 16;
  localparam integer RING_PTR_W = 4;
  localparam integer CELL_DEPTH = 2;
  localparam integer CELL_LEVEL_W = 2;
  localparam integer CELL_W = RDR_CMAX * RDR_SAMPLE_W;
  localparam integer STEP_W = RDR_LOG2_NAMAX;
  localparam integer SQUARE_W = 31;
  localparam integer FIELD_W = 8;
  localparam [RING_PTR_W:0] RING_FULL = RING_DEPTH[RING_PTR_W:0];
  localparam [CELL_LEVEL_W:0] CELL_FULL = CELL_DEPTH[CELL_LEVEL_W:0];

  input wire clk;
  input wire rst_n;
  input wire [RDR_DESC_W-1:0] seq_desc;
  input wire seq_cfar_start;
  input wire seq_clear;
  input wire cfar_det_valid;
  output wire ang_det_ready;
  input wire [RDR_RANGE_W-1:0] cfar_det_r;
  input wire [RDR_DOPPLER_W-1:0] cfar_det_d;
  input wire [RDR_LOG_W-1:0] cfar_det_power;
  input wire [RDR_LOG_W-1:0] cfar_det_margin;
  input wire cfar_done;
  output reg ang_cube_rd_valid;
  output reg [RDR_RANGE_W-1:0] ang_cube_rd_r;
  output reg [RDR_DOPPLER_W-1:0] ang_cube_rd_d;
  input wire cube_ang_valid;
  input wire [CELL_W-1:0] cube_ang_data;
  output reg ang_win_valid;
  output reg [RDR_SAMPLE_W-1:0] ang_win_data;
  output reg [RDR_CHAN_W-1:0] ang_win_chan;
  output reg ang_win_pad;
  output reg [RDR_TAG_W-1:0] ang_win_tag;
  input wire fft_out_valid;
  input wire [RDR_PART_W-1:0] fft_out_re;
  input wire [RDR_PART_W-1:0] fft_out_im;
  input wire [RDR_BIN_W-1:0] fft_out_bin;
  input wire [RDR_TAG_W-1:0] fft_out_tag;
  input wire fft_out_last;
  output reg ang_wr_valid;
  input wire dma_ang_wr_ready;
  output reg [RDR_AXI_ADDR_W-1:0] ang_wr_addr;
  output reg [RDR_AXI_DATA_W-1:0] ang_wdata;
  output reg [RDR_DET_W-1:0] ang_written;
  output reg ang_done;
  output wire ang_busy;

  // Frame configuration
  wire [RDR_LOG2_W-1:0] cfg_log2d = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W];
  wire [RDR_SHAPE_C_W-1:0] cfg_chans = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W];
  wire [RDR_SHAPE_LOG2NA_W-1:0] cfg_log2na =
      seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2NA_LSB+:RDR_SHAPE_LOG2NA_W];
  wire [RDR_AXI_ADDR_W-1:0] cfg_det_addr = seq_desc[32*RDR_W_DET_ADDR+:RDR_AXI_ADDR_W];
  wire [STEP_W:0] cfg_na = {{STEP_W{1'b0}}, 1'b1} << cfg_log2na;
  wire [STEP_W-1:0] cfg_last_step = cfg_na[STEP_W-1:0] - 1'b1;
  wire [RDR_DOPPLER_W:0] cfg_depth = {{RDR_DOPPLER_W{1'b0}}, 1'b1} << cfg_log2d;

  // Pass state
  reg ang_active;
  reg ang_cfar_seen;
  wire ang_idle_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_active    <= 1'b0;
      ang_cfar_seen <= 1'b0;
      ang_done      <= 1'b0;
    end else if (seq_clear) begin
      ang_active    <= 1'b0;
      ang_cfar_seen <= 1'b0;
      ang_done      <= 1'b0;
    end else begin
      ang_done <= 1'b0;
      if (seq_cfar_start) begin
        ang_active    <= 1'b1;
        ang_cfar_seen <= 1'b0;
      end else begin
        if (cfar_done) ang_cfar_seen <= 1'b1;
        if (ang_active && ang_cfar_seen && ang_idle_now) begin
          ang_active <= 1'b0;
          ang_done   <= 1'b1;
        end
      end
    end
  end

  // Detection ring
  reg [RING_PTR_W:0] ring_alloc;
  reg [RING_PTR_W:0] ring_finish;
  reg [RING_PTR_W:0] ring_issue;
  reg [RDR_RANGE_W-1:0] ring_r[0:RING_DEPTH-1];
  reg [RDR_DOPPLER_W-1:0] ring_d[0:RING_DEPTH-1];
  reg [RDR_LOG_W-1:0] ring_power[0:RING_DEPTH-1];
  reg [RDR_LOG_W-1:0] ring_margin[0:RING_DEPTH-1];
  reg [RDR_BIN_W-1:0] ring_angle[0:RING_DEPTH-1];
  wire [RING_PTR_W:0] ring_used = ring_alloc - ring_issue;

  // Cells in flight
  reg cell_read_s1;
  reg cell_read_s2;
  wire [CELL_LEVEL_W-1:0] cell_in_flight =
      {1'b0, ang_cube_rd_valid} + {1'b0, cell_read_s1} + {1'b0, cell_read_s2};
  wire cell_arrive = cube_ang_valid && cell_read_s2;
  wire [CELL_LEVEL_W-1:0] cell_level;
  wire cell_valid;
  wire [CELL_W-1:0] cell_data;
  wire [CELL_LEVEL_W:0] cell_claimed = {1'b0, cell_level} + {1'b0, cell_in_flight};
  wire cell_take;

  assign ang_det_ready = ang_active && (ring_used != RING_FULL) && (cell_claimed < CELL_FULL);
  wire det_pop = cfar_det_valid && ang_det_ready;

  // Take a detection and read its cell
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_alloc        <= {(RING_PTR_W + 1) {1'b0}};
      ang_cube_rd_valid <= 1'b0;
      cell_read_s1      <= 1'b0;
      cell_read_s2      <= 1'b0;
    end else if (seq_clear) begin
      ring_alloc        <= {(RING_PTR_W + 1) {1'b0}};
      ang_cube_rd_valid <= 1'b0;
      cell_read_s1      <= 1'b0;
      cell_read_s2      <= 1'b0;
    end else begin
      if (det_pop) ring_alloc <= ring_alloc + 1'b1;
      ang_cube_rd_valid <= det_pop;
      cell_read_s1      <= ang_cube_rd_valid;
      cell_read_s2      <= cell_read_s1;
    end
  end

  always @(posedge clk) begin
    if (det_pop) begin
      ring_r[ring_alloc[RING_PTR_W-1:0]]      <= cfar_det_r;
      ring_d[ring_alloc[RING_PTR_W-1:0]]      <= cfar_det_d;
      ring_power[ring_alloc[RING_PTR_W-1:0]]  <= cfar_det_power;
      ring_margin[ring_alloc[RING_PTR_W-1:0]] <= cfar_det_margin;
      ang_cube_rd_r                           <= cfar_det_r;
      ang_cube_rd_d                           <= cfar_det_d;
    end
  end

  // Hold the cube samples until the feeder takes them. Only answers to reads of this pass
  // are taken, so a read cut off by a clear leaves nothing behind.
  /* verilator lint_off PINCONNECTEMPTY */
  wf_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(CELL_DEPTH)
  ) u_cells (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear),
      .wr_valid(cell_arrive),
      .wr_ready(),
      .wr_data (cube_ang_data),
      .rd_valid(cell_valid),
      .rd_ready(cell_take),
      .rd_data (cell_data),
      .level   (cell_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Feed samples and padding
  reg feed_busy;
  reg [STEP_W-1:0] feed_step;
  reg [RDR_DET_W-1:0] feed_index;
  reg [CELL_W-1:0] feed_data;
  wire feed_last = feed_busy && (feed_step == cfg_last_step);
  wire feed_pad = (feed_step >= {{(STEP_W - RDR_SHAPE_C_W) {1'b0}}, cfg_chans});
  assign cell_take = cell_valid && (!feed_busy || feed_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_busy     <= 1'b0;
      feed_step     <= {STEP_W{1'b0}};
      feed_index    <= {RDR_DET_W{1'b0}};
      ang_win_valid <= 1'b0;
    end else if (seq_clear) begin
      feed_busy     <= 1'b0;
      feed_step     <= {STEP_W{1'b0}};
      feed_index    <= {RDR_DET_W{1'b0}};
      ang_win_valid <= 1'b0;
    end else begin
      if (seq_cfar_start) feed_index <= {RDR_DET_W{1'b0}};
      else if (feed_last) feed_index <= feed_index + 1'b1;
      if (cell_take) begin
        feed_busy <= 1'b1;
        feed_step <= {STEP_W{1'b0}};
      end else if (feed_last) begin
        feed_busy <= 1'b0;
        feed_step <= {STEP_W{1'b0}};
      end else if (feed_busy) begin
        feed_step <= feed_step + 1'b1;
      end
      ang_win_valid <= feed_busy;
    end
  end

  // The last step is always a padding zero, so the next cell may load under it
  always @(posedge clk) begin
    if (cell_take) feed_data <= cell_data;
    ang_win_data <= feed_pad ? {RDR_SAMPLE_W{1'b0}} :
        feed_data[feed_step[RDR_CHAN_W-1:0]*RDR_SAMPLE_W+:RDR_SAMPLE_W];
    ang_win_chan <= feed_pad ? {RDR_CHAN_W{1'b0}} : feed_step[RDR_CHAN_W-1:0];
    ang_win_pad <= feed_pad;
    ang_win_tag <= {{(RDR_TAG_W - RDR_DET_W) {1'b0}}, feed_index};
  end

  // Square the angle FFT outputs
  reg peak_valid_s1;
  reg peak_valid_s2;
  reg peak_valid_s3;
  reg [RDR_PART_W-1:0] peak_re_s1;
  reg [RDR_PART_W-1:0] peak_im_s1;
  reg [RDR_BIN_W-1:0] peak_bin_s1;
  reg [RDR_BIN_W-1:0] peak_bin_s2;
  reg [RDR_BIN_W-1:0] peak_bin_s3;
  reg peak_last_s1;
  reg peak_last_s2;
  reg peak_last_s3;
  reg [SQUARE_W-1:0] peak_square_re_s2;
  reg [SQUARE_W-1:0] peak_square_im_s2;
  reg [RDR_POWER_W-1:0] peak_power_s3;

  wire signed [RDR_PART_W-1:0] peak_re_signed_s1 = peak_re_s1;
  wire signed [RDR_PART_W-1:0] peak_im_signed_s1 = peak_im_s1;
  wire signed [2*RDR_PART_W-1:0] peak_re_product_s1 = peak_re_signed_s1 * peak_re_signed_s1;
  wire signed [2*RDR_PART_W-1:0] peak_im_product_s1 = peak_im_signed_s1 * peak_im_signed_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid_s1 <= 1'b0;
      peak_valid_s2 <= 1'b0;
      peak_valid_s3 <= 1'b0;
    end else if (seq_clear) begin
      peak_valid_s1 <= 1'b0;
      peak_valid_s2 <= 1'b0;
      peak_valid_s3 <= 1'b0;
    end else begin
      peak_valid_s1 <= fft_out_valid && ang_active;
      peak_valid_s2 <= peak_valid_s1;
      peak_valid_s3 <= peak_valid_s2;
    end
  end

  always @(posedge clk) begin
    peak_re_s1        <= fft_out_re;
    peak_im_s1        <= fft_out_im;
    peak_bin_s1       <= fft_out_bin;
    peak_last_s1      <= fft_out_last;
    peak_square_re_s2 <= peak_re_product_s1[SQUARE_W-1:0];
    peak_square_im_s2 <= peak_im_product_s1[SQUARE_W-1:0];
    peak_bin_s2       <= peak_bin_s1;
    peak_last_s2      <= peak_last_s1;
    peak_power_s3     <= {1'b0, peak_square_re_s2} + {1'b0, peak_square_im_s2};
    peak_bin_s3       <= peak_bin_s2;
    peak_last_s3      <= peak_last_s2;
  end

  // Track the peak. Bins arrive in bit-reversed order, so a tie goes to the lower bin.
  reg peak_first;
  reg [RDR_POWER_W-1:0] peak_best_power;
  reg [RDR_BIN_W-1:0] peak_best_bin;
  wire peak_better = peak_first || (peak_power_s3 > peak_best_power) ||
      ((peak_power_s3 == peak_best_power) && (peak_bin_s3 < peak_best_bin));
  wire [RDR_BIN_W-1:0] peak_bin_now = peak_better ? peak_bin_s3 : peak_best_bin;
  wire peak_finish = peak_valid_s3 && peak_last_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_first  <= 1'b1;
      ring_finish <= {(RING_PTR_W + 1) {1'b0}};
    end else if (seq_clear) begin
      peak_first  <= 1'b1;
      ring_finish <= {(RING_PTR_W + 1) {1'b0}};
    end else if (peak_valid_s3) begin
      peak_first <= peak_last_s3;
      if (peak_last_s3) ring_finish <= ring_finish + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (peak_valid_s3 && peak_better) begin
      peak_best_power <= peak_power_s3;
      peak_best_bin   <= peak_bin_s3;
    end
    if (peak_finish) ring_angle[ring_finish[RING_PTR_W-1:0]] <= peak_bin_now;
  end

  // Build the next record
  wire [RING_PTR_W-1:0] issue_slot = ring_issue[RING_PTR_W-1:0];
  wire record_next = (ring_issue != ring_finish) && (!ang_wr_valid || dma_ang_wr_ready);
  wire [FIELD_W-1:0] record_d = {{(FIELD_W - RDR_DOPPLER_W) {1'b0}}, ring_d[issue_slot]};
  wire [FIELD_W-1:0] record_angle = ring_angle[issue_slot];
  wire [FIELD_W-1:0] record_depth = {{(FIELD_W - RDR_DOPPLER_W - 1) {1'b0}}, cfg_depth};
  wire [FIELD_W-1:0] record_na = {{(FIELD_W - STEP_W - 1) {1'b0}}, cfg_na};
  wire [FIELD_W-1:0] record_doppler = (record_d >= {1'b0, record_depth[FIELD_W-1:1]}) ?
      record_d - record_depth : record_d;
  wire [FIELD_W-1:0] record_angle_signed = (record_angle >= {1'b0, record_na[FIELD_W-1:1]}) ?
      record_angle - record_na : record_angle;
  wire [RDR_DET_W-1:0] ang_handed =
      ang_written + {{(RDR_DET_W - 1) {1'b0}}, ang_wr_valid && dma_ang_wr_ready};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_issue   <= {(RING_PTR_W + 1) {1'b0}};
      ang_wr_valid <= 1'b0;
      ang_written  <= {RDR_DET_W{1'b0}};
    end else if (seq_clear) begin
      ring_issue   <= {(RING_PTR_W + 1) {1'b0}};
      ang_wr_valid <= 1'b0;
      ang_written  <= {RDR_DET_W{1'b0}};
    end else begin
      if (seq_cfar_start) ang_written <= {RDR_DET_W{1'b0}};
      else ang_written <= ang_handed;
      if (record_next) begin
        ring_issue   <= ring_issue + 1'b1;
        ang_wr_valid <= 1'b1;
      end else if (dma_ang_wr_ready) begin
        ang_wr_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (record_next) begin
      ang_wr_addr <= cfg_det_addr + {{(RDR_AXI_ADDR_W - RDR_DET_W - 3) {1'b0}}, ang_handed, 3'b000};
      ang_wdata <= {
        ring_margin[issue_slot],
        ring_power[issue_slot],
        {FIELD_W{1'b0}},
        record_angle_signed,
        record_doppler,
        ring_r[issue_slot]
      };
    end
  end

  // Fields the unit does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{
    seq_desc, fft_out_tag, peak_re_product_s1[2*RDR_PART_W-1], peak_im_product_s1[2*RDR_PART_W-1]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign ang_idle_now = !cfar_det_valid && (ring_alloc == ring_issue) && !ang_wr_valid &&
      !ang_cube_rd_valid && !cell_read_s1 && !cell_read_s2 && !cell_valid && !feed_busy;
  assign ang_busy = ang_active || ang_done || ang_wr_valid || (ring_alloc != ring_issue) ||
      ang_cube_rd_valid || cell_read_s1 || cell_read_s2 || cell_valid ||
      feed_busy || ang_win_valid || peak_valid_s1 || peak_valid_s2 || peak_valid_s3;

endmodule
