// Radar CFAR unit

module wf_rdr_cfar (
    clk,
    rst_n,
    seq_desc,
    seq_cfar_start,
    seq_clear,
    cfar_map_rd_valid,
    cfar_map_rd_addr,
    pow_map_rd_data,
    cfar_det_valid,
    ang_det_ready,
    cfar_det_r,
    cfar_det_d,
    cfar_det_power,
    cfar_det_margin,
    cfar_found,
    cfar_done,
    cfar_busy
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sweep states
  localparam [2:0] SWEEP_IDLE = 3'd0;
  localparam [2:0] SWEEP_RANGE = 3'd1;
  localparam [2:0] SWEEP_FLUSH = 3'd2;
  localparam [2:0] SWEEP_DOPPLER = 3'd3;
  localparam [2:0] SWEEP_READOUT = 3'd4;
  localparam [2:0] SWEEP_DRAIN = 3'd5;

  // Cell kinds
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_RANGE = 2'd1;
  localparam [1:0] KIND_DOPPLER = 2'd2;
  localparam [1:0] KIND_READOUT = 2'd3;

  localparam integer META_W = 2 + RDR_RANGE_W + RDR_DOPPLER_W;
  localparam integer STEP_W = 7;
  localparam integer SPAN_W = 5;
  localparam integer FLAT_W = RDR_MAP_ADDR_W;
  localparam integer BIT_W = 4;
  localparam integer DET_W = 48;
  localparam integer DET_LEVEL_W = 9;

  // Range flags must be stored before the sweep along Doppler reads them, and the last
  // range cells must leave the window centre before readout cells reach the window head.
  localparam [STEP_W-1:0] FLUSH_EXTRA = 7'd8;

  // The done pulse waits for the detection FIFO's head to show the last entry
  localparam [STEP_W-1:0] DRAIN_EXTRA = 7'd16;

  input wire clk;
  input wire rst_n;
  input wire [RDR_DESC_W-1:0] seq_desc;
  input wire seq_cfar_start;
  input wire seq_clear;
  output reg cfar_map_rd_valid;
  output reg [RDR_MAP_ADDR_W-1:0] cfar_map_rd_addr;
  input wire [RDR_LOG_W-1:0] pow_map_rd_data;
  output wire cfar_det_valid;
  input wire ang_det_ready;
  output wire [RDR_RANGE_W-1:0] cfar_det_r;
  output wire [RDR_DOPPLER_W-1:0] cfar_det_d;
  output wire [RDR_LOG_W-1:0] cfar_det_power;
  output wire [RDR_LOG_W-1:0] cfar_det_margin;
  output reg [RDR_COUNT_W-1:0] cfar_found;
  output reg cfar_done;
  output wire cfar_busy;

  // Frame configuration
  wire [RDR_LOG2_W-1:0] cfg_log2d = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W];
  wire [RDR_LOG2_W-1:0] cfg_log2rb = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2RB_LSB+:RDR_LOG2_W];
  wire [1:0] cfg_dir = seq_desc[32*RDR_W_CFAR+RDR_CFAR_DIR_LSB+:2];
  wire [1:0] cfg_mode = seq_desc[32*RDR_W_CFAR+RDR_CFAR_MODE_LSB+:2];
  wire [RDR_CFAR_G_W-1:0] cfg_guard = seq_desc[32*RDR_W_CFAR+RDR_CFAR_G_LSB+:RDR_CFAR_G_W];
  wire [1:0] cfg_tcode = seq_desc[32*RDR_W_CFAR+RDR_CFAR_TCODE_LSB+:2];
  wire cfg_peak = seq_desc[32*RDR_W_CFAR+RDR_CFAR_PEAK_BIT];
  wire [RDR_LEVEL_W-1:0] cfg_thresh =
      seq_desc[32*RDR_W_MAP_LEVEL+RDR_LEVEL_THRESH_LSB+:RDR_LEVEL_W];
  wire [RDR_DET_MAX_W-1:0] cfg_maxdet = seq_desc[32*RDR_W_DET_MAX+:RDR_DET_MAX_W];
  wire [RDR_DOPPLER_W:0] cfg_depth = {{RDR_DOPPLER_W{1'b0}}, 1'b1} << cfg_log2d;
  wire [RDR_DOPPLER_W-1:0] cfg_last_d = cfg_depth[RDR_DOPPLER_W-1:0] - 1'b1;
  wire [RDR_RANGE_W:0] cfg_rows = {{RDR_RANGE_W{1'b0}}, 1'b1} << cfg_log2rb;
  wire [RDR_RANGE_W-1:0] cfg_last_r = cfg_rows[RDR_RANGE_W-1:0] - 1'b1;
  wire [SPAN_W-1:0] cfg_train = {{(SPAN_W - 2) {1'b0}}, 2'b10} << cfg_tcode;
  wire [SPAN_W-1:0] cfg_span = cfg_train + {{(SPAN_W - RDR_CFAR_G_W) {1'b0}}, cfg_guard};
  wire [STEP_W-1:0] cfg_span_step = {{(STEP_W - SPAN_W) {1'b0}}, cfg_span};
  wire [STEP_W-1:0] cfg_depth_step = {{(STEP_W - RDR_DOPPLER_W - 1) {1'b0}}, cfg_depth};
  wire [RDR_DOPPLER_W-1:0] cfg_line_first = cfg_depth[RDR_DOPPLER_W-1:0] - {1'b0, cfg_span};
  wire [STEP_W-1:0] cfg_line_last = cfg_depth_step + {cfg_span_step[STEP_W-2:0], 1'b0} - 1'b1;
  wire [STEP_W-1:0] cfg_cut_end = cfg_depth_step + cfg_span_step;
  wire [STEP_W-1:0] cfg_flush_last = cfg_span_step + FLUSH_EXTRA;
  wire [STEP_W-1:0] cfg_drain_last = cfg_span_step + DRAIN_EXTRA;

  // Sweep sequencer
  reg [2:0] sweep_state;
  reg [RDR_RANGE_W-1:0] sweep_r;
  reg [RDR_DOPPLER_W-1:0] sweep_d;
  reg [STEP_W-1:0] sweep_step;
  reg [META_W-1:0] read_meta;
  reg [META_W-1:0] read_meta_s1;
  reg [META_W-1:0] read_meta_s2;
  reg [META_W-1:0] read_meta_s3;
  reg [RDR_LOG_W-1:0] read_data_s3;
  reg read_valid_s1;
  reg read_valid_s2;
  reg read_valid_s3;

  wire sweep_reading = (sweep_state == SWEEP_RANGE) || (sweep_state == SWEEP_DOPPLER) ||
      (sweep_state == SWEEP_READOUT);
  wire sweep_r_last = (sweep_r == cfg_last_r);
  wire sweep_d_last = (sweep_d == cfg_last_d);
  wire sweep_step_cut = (sweep_step >= cfg_span_step) && (sweep_step < cfg_cut_end);
  reg [1:0] sweep_kind;

  always @(*) begin
    case (sweep_state)
      SWEEP_RANGE: sweep_kind = KIND_RANGE;
      SWEEP_DOPPLER: sweep_kind = sweep_step_cut ? KIND_DOPPLER : KIND_NONE;
      SWEEP_READOUT: sweep_kind = KIND_READOUT;
      default: sweep_kind = KIND_NONE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state <= SWEEP_IDLE;
      sweep_r     <= {RDR_RANGE_W{1'b0}};
      sweep_d     <= {RDR_DOPPLER_W{1'b0}};
      sweep_step  <= {STEP_W{1'b0}};
      cfar_done   <= 1'b0;
    end else if (seq_clear) begin
      sweep_state <= SWEEP_IDLE;
      sweep_r     <= {RDR_RANGE_W{1'b0}};
      sweep_d     <= {RDR_DOPPLER_W{1'b0}};
      sweep_step  <= {STEP_W{1'b0}};
      cfar_done   <= 1'b0;
    end else begin
      cfar_done <= 1'b0;
      case (sweep_state)
        SWEEP_IDLE: begin
          if (seq_cfar_start) begin
            sweep_r    <= {RDR_RANGE_W{1'b0}};
            sweep_step <= {STEP_W{1'b0}};
            if (cfg_dir[0]) begin
              sweep_state <= SWEEP_RANGE;
              sweep_d     <= {RDR_DOPPLER_W{1'b0}};
            end else if (cfg_dir[1]) begin
              sweep_state <= SWEEP_DOPPLER;
              sweep_d     <= cfg_line_first;
            end else begin
              sweep_state <= SWEEP_DRAIN;
            end
          end
        end

        // Along range: d outer, r inner
        SWEEP_RANGE: begin
          sweep_r <= sweep_r + 1'b1;
          if (sweep_r_last) begin
            sweep_r <= {RDR_RANGE_W{1'b0}};
            sweep_d <= sweep_d + 1'b1;
            if (sweep_d_last) sweep_state <= SWEEP_FLUSH;
          end
        end

        SWEEP_FLUSH: begin
          sweep_step <= sweep_step + 1'b1;
          if (sweep_step == cfg_flush_last) begin
            sweep_step  <= {STEP_W{1'b0}};
            sweep_r     <= {RDR_RANGE_W{1'b0}};
            sweep_state <= cfg_dir[1] ? SWEEP_DOPPLER : SWEEP_READOUT;
            sweep_d     <= cfg_dir[1] ? cfg_line_first : {RDR_DOPPLER_W{1'b0}};
          end
        end

        // Along Doppler: r outer, d inner, G + T cells beyond each end of the line
        SWEEP_DOPPLER: begin
          sweep_step <= sweep_step + 1'b1;
          sweep_d    <= (sweep_d + 1'b1) & cfg_last_d;
          if (sweep_step == cfg_line_last) begin
            sweep_step <= {STEP_W{1'b0}};
            sweep_d    <= cfg_line_first;
            sweep_r    <= sweep_r + 1'b1;
            if (sweep_r_last) sweep_state <= SWEEP_DRAIN;
          end
        end

        // Flags only, r outer, d inner
        SWEEP_READOUT: begin
          sweep_d <= sweep_d + 1'b1;
          if (sweep_d_last) begin
            sweep_d <= {RDR_DOPPLER_W{1'b0}};
            sweep_r <= sweep_r + 1'b1;
            if (sweep_r_last) sweep_state <= SWEEP_DRAIN;
          end
        end

        SWEEP_DRAIN: begin
          sweep_step <= sweep_step + 1'b1;
          if (sweep_step == cfg_drain_last) begin
            sweep_step  <= {STEP_W{1'b0}};
            sweep_state <= SWEEP_IDLE;
            cfar_done   <= 1'b1;
          end
        end

        default: sweep_state <= SWEEP_IDLE;
      endcase
    end
  end

  // Issue the map read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfar_map_rd_valid <= 1'b0;
      read_valid_s1     <= 1'b0;
      read_valid_s2     <= 1'b0;
      read_valid_s3     <= 1'b0;
    end else if (seq_clear) begin
      cfar_map_rd_valid <= 1'b0;
      read_valid_s1     <= 1'b0;
      read_valid_s2     <= 1'b0;
      read_valid_s3     <= 1'b0;
    end else begin
      cfar_map_rd_valid <= sweep_reading;
      read_valid_s1     <= cfar_map_rd_valid;
      read_valid_s2     <= read_valid_s1;
      read_valid_s3     <= read_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (sweep_reading) begin
      cfar_map_rd_addr <= ({{(RDR_MAP_ADDR_W - RDR_RANGE_W) {1'b0}}, sweep_r} << cfg_log2d) |
          {{(RDR_MAP_ADDR_W - RDR_DOPPLER_W) {1'b0}}, sweep_d};
    end
    read_meta    <= {sweep_kind, sweep_r, sweep_d};
    read_meta_s1 <= read_meta;
    read_meta_s2 <= read_meta_s1;
    read_meta_s3 <= read_meta_s2;
  end

  // Register the map data as it leaves the macro, since it arrives late in the cycle
  always @(posedge clk) begin
    read_data_s3 <= pow_map_rd_data;
  end

  // Window and cell test
  wire win_flag_rd;
  wire [RDR_FLAG_ADDR_W-1:0] win_flag_rd_addr;
  wire [RDR_FLAG_WORD_W-1:0] flag_dout;
  reg [RDR_FLAG_WORD_W-1:0] flag_word_s3;
  wire win_range_valid_s4;
  wire win_range_flag_s4;
  wire [FLAT_W-1:0] win_range_flat_s4;
  wire win_det_valid_s4;
  wire [RDR_RANGE_W-1:0] win_det_r_s4;
  wire [RDR_DOPPLER_W-1:0] win_det_d_s4;
  wire [RDR_LOG_W-1:0] win_det_power_s4;
  wire [RDR_LOG_W-1:0] win_det_margin_s4;
  wire win_active;

  wf_rdr_cfar_win u_win (
      .clk               (clk),
      .rst_n             (rst_n),
      .win_clear         (seq_clear || seq_cfar_start),
      .cfg_range_flags   (cfg_dir[0]),
      .cfg_mode          (cfg_mode),
      .cfg_guard         (cfg_guard),
      .cfg_tcode         (cfg_tcode),
      .cfg_thresh        (cfg_thresh),
      .cfg_peak          (cfg_peak),
      .cfg_log2rb        (cfg_log2rb),
      .win_push_valid    (read_valid_s3),
      .win_push_data     (read_data_s3),
      .win_push_meta     (read_meta_s3),
      .win_flag_rd       (win_flag_rd),
      .win_flag_rd_addr  (win_flag_rd_addr),
      .win_flag_word_s3  (flag_word_s3),
      .win_range_valid_s4(win_range_valid_s4),
      .win_range_flag_s4 (win_range_flag_s4),
      .win_range_flat_s4 (win_range_flat_s4),
      .win_det_valid_s4  (win_det_valid_s4),
      .win_det_r_s4      (win_det_r_s4),
      .win_det_d_s4      (win_det_d_s4),
      .win_det_power_s4  (win_det_power_s4),
      .win_det_margin_s4 (win_det_margin_s4),
      .win_active        (win_active)
  );

  // Collect range flags, 16 to a word
  reg [RDR_FLAG_WORD_W-2:0] flag_collect;
  wire flag_word_full = win_range_valid_s4 && (win_range_flat_s4[BIT_W-1:0] == {BIT_W{1'b1}});

  always @(posedge clk) begin
    if (win_range_valid_s4) flag_collect[win_range_flat_s4[BIT_W-1:0]] <= win_range_flag_s4;
  end

  // Flag memory port. Inputs are registered and held between accesses, so the macro
  // sleeps with quiet inputs outside the CFAR pass.
  reg flag_men;
  reg flag_wen;
  reg [RDR_FLAG_ADDR_W-1:0] flag_addr;
  reg [RDR_FLAG_WORD_W-1:0] flag_din;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_men <= 1'b0;
      flag_wen <= 1'b0;
    end else begin
      flag_men <= flag_word_full || win_flag_rd;
      flag_wen <= flag_word_full;
    end
  end

  always @(posedge clk) begin
    if (flag_word_full) begin
      flag_addr <= win_range_flat_s4[FLAT_W-1:BIT_W];
      flag_din  <= {win_range_flag_s4, flag_collect};
    end else if (win_flag_rd) begin
      flag_addr <= win_flag_rd_addr;
    end
    flag_word_s3 <= flag_dout;
  end

  // Read on every enabled cycle without a write
  wire flag_ren = !flag_wen;

  wf_sram_sp #(
      .DEPTH (RDR_FLAG_DEPTH),
      .ADDR_W(RDR_FLAG_ADDR_W),
      .WIDTH (RDR_FLAG_WORD_W)
  ) u_flags (
      .clk (clk),
      .men (flag_men),
      .wen (flag_wen),
      .ren (flag_ren),
      .addr(flag_addr),
      .din (flag_din),
      .dout(flag_dout)
  );

  // Count and queue detections
  wire det_push =
      win_det_valid_s4 && (cfar_found < {{(RDR_COUNT_W - RDR_DET_MAX_W) {1'b0}}, cfg_maxdet});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfar_found <= {RDR_COUNT_W{1'b0}};
    else if (seq_clear || seq_cfar_start) cfar_found <= {RDR_COUNT_W{1'b0}};
    else if (win_det_valid_s4) cfar_found <= cfar_found + 1'b1;
  end

  // Detection FIFO
  wire [DET_W-1:0] det_entry = {
    2'b00, win_det_margin_s4, win_det_power_s4, win_det_d_s4, win_det_r_s4
  };
  wire [DET_W-1:0] det_head;
  wire [DET_LEVEL_W-1:0] det_level;

  /* verilator lint_off PINCONNECTEMPTY */
  wf_sram_fifo #(
      .WIDTH(DET_W),
      .DEPTH(RDR_DETMAX)
  ) u_dets (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear),
      .wr_valid(det_push),
      .wr_ready(),
      .wr_data (det_entry),
      .rd_valid(cfar_det_valid),
      .rd_ready(ang_det_ready),
      .rd_data (det_head),
      .level   (det_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cfar_det_r = det_head[RDR_RANGE_W-1:0];
  assign cfar_det_d = det_head[RDR_RANGE_W+:RDR_DOPPLER_W];
  assign cfar_det_power = det_head[RDR_RANGE_W+RDR_DOPPLER_W+:RDR_LOG_W];
  assign cfar_det_margin = det_head[RDR_RANGE_W+RDR_DOPPLER_W+RDR_LOG_W+:RDR_LOG_W];

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{cfg_rows[RDR_RANGE_W], det_head[DET_W-1:DET_W-2]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfar_busy =
      (sweep_state != SWEEP_IDLE) || cfar_done || cfar_map_rd_valid || read_valid_s1 ||
      read_valid_s2 || read_valid_s3 || win_active || flag_men ||
      (det_level != {DET_LEVEL_W{1'b0}});

endmodule
