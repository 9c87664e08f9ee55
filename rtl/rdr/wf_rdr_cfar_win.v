// CFAR window and cell test

module wf_rdr_cfar_win (
    clk,
    rst_n,
    win_clear,
    cfg_range_flags,
    cfg_mode,
    cfg_guard,
    cfg_tcode,
    cfg_thresh,
    cfg_peak,
    cfg_log2rb,
    win_push_valid,
    win_push_data,
    win_push_meta,
    win_flag_rd,
    win_flag_rd_addr,
    win_flag_word_s3,
    win_range_valid_s4,
    win_range_flag_s4,
    win_range_flat_s4,
    win_det_valid_s4,
    win_det_r_s4,
    win_det_d_s4,
    win_det_power_s4,
    win_det_margin_s4,
    win_active
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Cell kinds
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_RANGE = 2'd1;
  localparam [1:0] KIND_DOPPLER = 2'd2;
  localparam [1:0] KIND_READOUT = 2'd3;

  localparam integer META_W = 2 + RDR_RANGE_W + RDR_DOPPLER_W;
  localparam integer TRAIN_MAX = 16;
  localparam integer GUARD_MAX = 4;
  localparam integer SPAN_MAX = GUARD_MAX + TRAIN_MAX;
  localparam integer WINDOW_LEN = 2 * SPAN_MAX + 1;
  localparam integer SUM_W = RDR_LOG_W + 4;
  localparam integer TAP_W = 6;
  localparam integer SPAN_W = 5;
  localparam integer FLAT_W = RDR_MAP_ADDR_W;
  localparam integer BIT_W = 4;
  localparam integer CMP_W = RDR_LOG_W + 2;

  input wire clk;
  input wire rst_n;
  input wire win_clear;
  input wire cfg_range_flags;
  input wire [1:0] cfg_mode;
  input wire [RDR_CFAR_G_W-1:0] cfg_guard;
  input wire [1:0] cfg_tcode;
  input wire [RDR_LEVEL_W-1:0] cfg_thresh;
  input wire cfg_peak;
  input wire [RDR_LOG2_W-1:0] cfg_log2rb;
  input wire win_push_valid;
  input wire [RDR_LOG_W-1:0] win_push_data;
  input wire [META_W-1:0] win_push_meta;
  output wire win_flag_rd;
  output wire [RDR_FLAG_ADDR_W-1:0] win_flag_rd_addr;
  input wire [RDR_FLAG_WORD_W-1:0] win_flag_word_s3;
  output reg win_range_valid_s4;
  output reg win_range_flag_s4;
  output reg [FLAT_W-1:0] win_range_flat_s4;
  output reg win_det_valid_s4;
  output reg [RDR_RANGE_W-1:0] win_det_r_s4;
  output reg [RDR_DOPPLER_W-1:0] win_det_d_s4;
  output reg [RDR_LOG_W-1:0] win_det_power_s4;
  output reg [RDR_LOG_W-1:0] win_det_margin_s4;
  output wire win_active;

  integer tap;

  // Window geometry
  wire [SPAN_W-1:0] train = {{(SPAN_W - 2) {1'b0}}, 2'b10} << cfg_tcode;
  wire [2:0] log2_train = {1'b0, cfg_tcode} + 3'd1;
  wire [SPAN_W-1:0] span = train + {{(SPAN_W - RDR_CFAR_G_W) {1'b0}}, cfg_guard};
  wire [TAP_W-1:0] tap_lead_out = {1'b0, train} - 1'b1;
  wire [TAP_W-1:0] tap_lag_in = {1'b0, train} + {2'b00, cfg_guard, 1'b0};
  wire [TAP_W-1:0] tap_centre = {1'b0, span};
  wire [TAP_W-1:0] tap_before = tap_centre + 1'b1;
  wire [TAP_W-1:0] tap_after = tap_centre - 1'b1;
  wire [TAP_W-1:0] tap_lag_out = {train, 1'b0} + {2'b00, cfg_guard, 1'b0};
  wire [RDR_RANGE_W:0] last_row = ({{RDR_RANGE_W{1'b0}}, 1'b1} << cfg_log2rb) - 1'b1;

  // Window and training sums
  reg [RDR_LOG_W-1:0] window[0:WINDOW_LEN-1];
  reg [META_W-1:0] meta[0:SPAN_MAX];
  reg [SUM_W-1:0] sum_lead;
  reg [SUM_W-1:0] sum_lag;
  wire [RDR_LOG_W-1:0] push_value = win_push_valid ? win_push_data : {RDR_LOG_W{1'b0}};
  wire [SUM_W-1:0] push_wide = {4'd0, push_value};
  wire [SUM_W-1:0] lead_out_wide = {4'd0, window[tap_lead_out]};
  wire [SUM_W-1:0] lag_in_wide = {4'd0, window[tap_lag_in]};
  wire [SUM_W-1:0] lag_out_wide = {4'd0, window[tap_lag_out]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < WINDOW_LEN; tap = tap + 1) window[tap] <= {RDR_LOG_W{1'b0}};
      for (tap = 0; tap <= SPAN_MAX; tap = tap + 1) meta[tap] <= {META_W{1'b0}};
      sum_lead <= {SUM_W{1'b0}};
      sum_lag  <= {SUM_W{1'b0}};
    end else if (win_clear) begin
      for (tap = 0; tap < WINDOW_LEN; tap = tap + 1) window[tap] <= {RDR_LOG_W{1'b0}};
      for (tap = 0; tap <= SPAN_MAX; tap = tap + 1) meta[tap] <= {META_W{1'b0}};
      sum_lead <= {SUM_W{1'b0}};
      sum_lag  <= {SUM_W{1'b0}};
    end else begin
      window[0] <= push_value;
      for (tap = 1; tap < WINDOW_LEN; tap = tap + 1) window[tap] <= window[tap-1];
      meta[0] <= win_push_valid ? win_push_meta : {META_W{1'b0}};
      for (tap = 1; tap <= SPAN_MAX; tap = tap + 1) meta[tap] <= meta[tap-1];
      sum_lead <= sum_lead + push_wide - lead_out_wide;
      sum_lag  <= sum_lag + lag_in_wide - lag_out_wide;
    end
  end

  // Pick the cell under test: the newest cell in readout, else the window centre
  wire [META_W-1:0] meta_new = meta[0];
  wire [META_W-1:0] meta_centre = meta[span];
  wire [1:0] kind_new = meta_new[META_W-1-:2];
  wire [1:0] kind_centre = meta_centre[META_W-1-:2];
  wire readout = (kind_new == KIND_READOUT);
  wire centre_ok = (kind_centre == KIND_RANGE) || (kind_centre == KIND_DOPPLER);
  wire [META_W-1:0] cut_meta = readout ? meta_new : meta_centre;
  wire [1:0] cut_kind = readout ? KIND_READOUT : (centre_ok ? kind_centre : KIND_NONE);
  wire [RDR_RANGE_W-1:0] cut_r = cut_meta[RDR_DOPPLER_W+:RDR_RANGE_W];
  wire [RDR_DOPPLER_W-1:0] cut_d = cut_meta[RDR_DOPPLER_W-1:0];
  wire [RDR_LOG_W-1:0] cut_value = readout ? window[0] : window[tap_centre];
  wire cut_is_range = (cut_kind == KIND_RANGE);
  wire [FLAT_W-1:0] cut_flat = ({{(FLAT_W - RDR_DOPPLER_W) {1'b0}}, cut_d} << cfg_log2rb) |
      {{(FLAT_W - RDR_RANGE_W) {1'b0}}, cut_r};
  wire [RDR_RANGE_W:0] cut_r_wide = {1'b0, cut_r};
  wire [RDR_RANGE_W:0] span_wide = {{(RDR_RANGE_W + 1 - SPAN_W) {1'b0}}, span};

  // Read its range flag
  assign win_flag_rd =
      cfg_range_flags && ((cut_kind == KIND_DOPPLER) || (cut_kind == KIND_READOUT));
  assign win_flag_rd_addr = cut_flat[FLAT_W-1:BIT_W];

  // Stage 1: cell, neighbours, sums and edges
  reg [1:0] kind_s1;
  reg [RDR_RANGE_W-1:0] r_s1;
  reg [RDR_DOPPLER_W-1:0] d_s1;
  reg [RDR_LOG_W-1:0] value_s1;
  reg [RDR_LOG_W-1:0] before_s1;
  reg [RDR_LOG_W-1:0] after_s1;
  reg [SUM_W-1:0] sum_lag_s1;
  reg [SUM_W-1:0] sum_lead_s1;
  reg lag_ok_s1;
  reg lead_ok_s1;
  reg before_ok_s1;
  reg after_ok_s1;
  reg [FLAT_W-1:0] flat_s1;

  // Stage 2: noise estimate and peak check
  reg [1:0] kind_s2;
  reg [RDR_RANGE_W-1:0] r_s2;
  reg [RDR_DOPPLER_W-1:0] d_s2;
  reg [RDR_LOG_W-1:0] value_s2;
  reg [RDR_LOG_W-1:0] noise_s2;
  reg peak_ok_s2;
  reg [FLAT_W-1:0] flat_s2;

  // Stage 3: threshold
  reg [1:0] kind_s3;
  reg [RDR_RANGE_W-1:0] r_s3;
  reg [RDR_DOPPLER_W-1:0] d_s3;
  reg [RDR_LOG_W-1:0] value_s3;
  reg [RDR_LOG_W-1:0] margin_s3;
  reg passed_s3;
  reg [FLAT_W-1:0] flat_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1 <= KIND_NONE;
      kind_s2 <= KIND_NONE;
      kind_s3 <= KIND_NONE;
    end else if (win_clear) begin
      kind_s1 <= KIND_NONE;
      kind_s2 <= KIND_NONE;
      kind_s3 <= KIND_NONE;
    end else begin
      kind_s1 <= cut_kind;
      kind_s2 <= kind_s1;
      kind_s3 <= kind_s2;
    end
  end

  // Take the cell and its edges
  always @(posedge clk) begin
    r_s1         <= cut_r;
    d_s1         <= cut_d;
    value_s1     <= cut_value;
    before_s1    <= window[tap_before];
    after_s1     <= window[tap_after];
    sum_lag_s1   <= sum_lag;
    sum_lead_s1  <= sum_lead;
    lag_ok_s1    <= !cut_is_range || (cut_r_wide >= span_wide);
    lead_ok_s1   <= !cut_is_range || (cut_r_wide + span_wide <= last_row);
    before_ok_s1 <= !cut_is_range || (cut_r != {RDR_RANGE_W{1'b0}});
    after_ok_s1  <= !cut_is_range || (cut_r_wide != last_row);
    flat_s1      <= cut_flat;
  end

  // Form the noise estimate
  wire [SUM_W-1:0] mean_lag_s1 = sum_lag_s1 >> log2_train;
  wire [SUM_W-1:0] mean_lead_s1 = sum_lead_s1 >> log2_train;
  wire [SUM_W:0] sum_both_s1 = {1'b0, sum_lag_s1} + {1'b0, sum_lead_s1};
  wire [SUM_W:0] mean_both_s1 = sum_both_s1 >> (log2_train + 3'd1);
  wire lag_larger_s1 = (mean_lag_s1 > mean_lead_s1);
  reg [SUM_W-1:0] noise_s1;

  always @(*) begin
    if (lag_ok_s1 && lead_ok_s1) begin
      case (cfg_mode)
        RDR_MODE_GO: noise_s1 = lag_larger_s1 ? mean_lag_s1 : mean_lead_s1;
        RDR_MODE_SO: noise_s1 = lag_larger_s1 ? mean_lead_s1 : mean_lag_s1;
        default: noise_s1 = mean_both_s1[SUM_W-1:0];
      endcase
    end else if (lag_ok_s1) begin
      noise_s1 = mean_lag_s1;
    end else begin
      noise_s1 = mean_lead_s1;
    end
  end

  always @(posedge clk) begin
    r_s2 <= r_s1;
    d_s2 <= d_s1;
    value_s2 <= value_s1;
    noise_s2 <= noise_s1[RDR_LOG_W-1:0];
    peak_ok_s2 <= (!before_ok_s1 || value_s1 >= before_s1) &&
        (!after_ok_s1 || value_s1 >= after_s1);
    flat_s2 <= flat_s1;
  end

  // Apply the threshold
  wire [CMP_W-1:0] level_s2 = {2'b00, noise_s2} + {2'b00, cfg_thresh};
  wire passed_now_s2 = ({2'b00, value_s2} >= level_s2) && (!cfg_peak || peak_ok_s2);

  always @(posedge clk) begin
    r_s3      <= r_s2;
    d_s3      <= d_s2;
    value_s3  <= value_s2;
    margin_s3 <= value_s2 - noise_s2;
    passed_s3 <= passed_now_s2;
    flat_s3   <= flat_s2;
  end

  // Combine and emit
  wire flag_bit_s3 = win_flag_word_s3[flat_s3[BIT_W-1:0]];
  wire range_ok_s3 = !cfg_range_flags || flag_bit_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_range_valid_s4 <= 1'b0;
      win_det_valid_s4   <= 1'b0;
    end else if (win_clear) begin
      win_range_valid_s4 <= 1'b0;
      win_det_valid_s4   <= 1'b0;
    end else begin
      win_range_valid_s4 <= (kind_s3 == KIND_RANGE);
      win_det_valid_s4   <= ((kind_s3 == KIND_DOPPLER) && passed_s3 && range_ok_s3) ||
          ((kind_s3 == KIND_READOUT) && flag_bit_s3);
    end
  end

  always @(posedge clk) begin
    win_range_flag_s4 <= passed_s3;
    win_range_flat_s4 <= flat_s3;
    win_det_r_s4      <= r_s3;
    win_det_d_s4      <= d_s3;
    win_det_power_s4  <= value_s3;
    win_det_margin_s4 <= (kind_s3 == KIND_DOPPLER) ? margin_s3 : {RDR_LOG_W{1'b0}};
  end

  // Bits the test does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{cut_meta[META_W-1-:2], mean_both_s1[SUM_W], noise_s1[SUM_W-1:RDR_LOG_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign win_active = (kind_s1 != KIND_NONE) || (kind_s2 != KIND_NONE) || (kind_s3 != KIND_NONE) ||
      win_range_valid_s4 || win_det_valid_s4;

endmodule
