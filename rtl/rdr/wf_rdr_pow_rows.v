// Map row buffer and row writes

module wf_rdr_pow_rows (
    clk,
    rst_n,
    rows_clear,
    seq_desc,
    rows_wr_en,
    rows_wr_lane,
    rows_wr_half,
    rows_wr_pixel,
    rows_wr_value,
    rows_done,
    pow_wr_valid,
    dma_pow_wr_ready,
    pow_wr_addr,
    pow_wr_beats,
    pow_wdata_valid,
    dma_pow_wdata_ready,
    pow_wdata,
    pow_row_free,
    rows_all_sent,
    rows_busy
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_DEPTH = 256;
  localparam integer LANE_ADDR_W = 8;
  localparam integer ROW_COUNT_W = RDR_RANGE_W + 1;
  localparam integer BEAT_FIFO_DEPTH = 4;
  localparam integer BEAT_LEVEL_W = 3;
  localparam integer READ_LAT = 2;
  localparam [BEAT_LEVEL_W-1:0] BEAT_FIFO_FULL = BEAT_FIFO_DEPTH[BEAT_LEVEL_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire rows_clear;
  input wire [RDR_DESC_W-1:0] seq_desc;
  input wire rows_wr_en;
  input wire [RDR_CHAN_W-1:0] rows_wr_lane;
  input wire rows_wr_half;
  input wire [RDR_DOPPLER_W-1:0] rows_wr_pixel;
  input wire [RDR_LOG_W-1:0] rows_wr_value;
  input wire rows_done;
  output reg pow_wr_valid;
  input wire dma_pow_wr_ready;
  output reg [RDR_AXI_ADDR_W-1:0] pow_wr_addr;
  output wire [RDR_CMD_BEATS_W-1:0] pow_wr_beats;
  output wire pow_wdata_valid;
  input wire dma_pow_wdata_ready;
  output wire [RDR_AXI_DATA_W-1:0] pow_wdata;
  output reg pow_row_free;
  output wire rows_all_sent;
  output wire rows_busy;

  integer lane_index;

  // Frame configuration
  wire [RDR_LOG2_W-1:0] cfg_log2d = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W];
  wire [RDR_LOG2_W-1:0] cfg_log2rb = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2RB_LSB+:RDR_LOG2_W];
  wire [RDR_SHAPE_C_W-1:0] cfg_chans = seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W];
  wire cfg_map16 = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_MAP16_BIT];
  wire cfg_perchan = seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_PERCHAN_BIT];
  wire [RDR_AXI_ADDR_W-1:0] cfg_map_addr = seq_desc[32*RDR_W_MAP_ADDR+:RDR_AXI_ADDR_W];
  wire [RDR_MAP_PITCH_W-1:0] cfg_pitch =
      seq_desc[32*RDR_W_MAP_CFG+RDR_MAP_PITCH_LSB+:RDR_MAP_PITCH_W];
  wire [RDR_DOPPLER_W:0] cfg_depth = {{RDR_DOPPLER_W{1'b0}}, 1'b1} << cfg_log2d;
  wire [ROW_COUNT_W-1:0] cfg_rows = {{(ROW_COUNT_W - 1) {1'b0}}, 1'b1} << cfg_log2rb;
  wire [RDR_DOPPLER_W-1:0] cfg_last_pixel = cfg_depth[RDR_DOPPLER_W-1:0] - 1'b1;
  wire [RDR_SHAPE_C_W-1:0] cfg_lanes =
      cfg_perchan ? cfg_chans : {{(RDR_SHAPE_C_W - 1) {1'b0}}, 1'b1};

  assign pow_wr_beats = {{(RDR_CMD_BEATS_W - RDR_DOPPLER_W - 1) {1'b0}}, cfg_depth};

  // Row counters by stage
  reg [ROW_COUNT_W-1:0] rows_complete;
  reg [ROW_COUNT_W-1:0] rows_commanded;
  reg [ROW_COUNT_W-1:0] rows_read;
  reg [ROW_COUNT_W-1:0] rows_sent;
  reg [RDR_DOPPLER_W-1:0] rows_read_pixel;
  reg [RDR_DOPPLER_W-1:0] rows_sent_beat;
  reg [READ_LAT-1:0] rows_read_pipe;
  reg [1:0] rows_in_flight;

  wire [BEAT_LEVEL_W-1:0] beat_level;
  wire beat_valid;
  wire [RDR_AXI_DATA_W-1:0] beat_data;
  wire beat_pop = beat_valid && dma_pow_wdata_ready;
  wire beat_last = beat_pop && (rows_sent_beat == cfg_last_pixel);
  wire [BEAT_LEVEL_W-1:0] beat_claimed = beat_level + {1'b0, rows_in_flight};
  wire rows_read_go = (rows_read != rows_complete) && (beat_claimed < BEAT_FIFO_FULL);
  wire rows_read_end = rows_read_go && (rows_read_pixel == cfg_last_pixel);
  wire rows_cmd_take = pow_wr_valid && dma_pow_wr_ready;
  wire rows_cmd_next = (rows_commanded != rows_complete) && (!pow_wr_valid || dma_pow_wr_ready);

  assign rows_all_sent = (rows_sent == cfg_rows) && (rows_commanded == cfg_rows) && !pow_wr_valid;
  assign rows_busy =
      (rows_sent != rows_complete) || pow_wr_valid || (rows_commanded != rows_complete);

  // Count rows and pixels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_complete   <= {ROW_COUNT_W{1'b0}};
      rows_read       <= {ROW_COUNT_W{1'b0}};
      rows_sent       <= {ROW_COUNT_W{1'b0}};
      rows_read_pixel <= {RDR_DOPPLER_W{1'b0}};
      rows_sent_beat  <= {RDR_DOPPLER_W{1'b0}};
      rows_read_pipe  <= {READ_LAT{1'b0}};
      rows_in_flight  <= 2'd0;
      pow_row_free    <= 1'b0;
    end else if (rows_clear) begin
      rows_complete   <= {ROW_COUNT_W{1'b0}};
      rows_read       <= {ROW_COUNT_W{1'b0}};
      rows_sent       <= {ROW_COUNT_W{1'b0}};
      rows_read_pixel <= {RDR_DOPPLER_W{1'b0}};
      rows_sent_beat  <= {RDR_DOPPLER_W{1'b0}};
      rows_read_pipe  <= {READ_LAT{1'b0}};
      rows_in_flight  <= 2'd0;
      pow_row_free    <= 1'b0;
    end else begin
      if (rows_done) rows_complete <= rows_complete + 1'b1;

      if (rows_read_go) begin
        rows_read_pixel <= rows_read_end ? {RDR_DOPPLER_W{1'b0}} : rows_read_pixel + 1'b1;
        if (rows_read_end) rows_read <= rows_read + 1'b1;
      end
      rows_read_pipe <= {rows_read_pipe[READ_LAT-2:0], rows_read_go};
      rows_in_flight <= rows_in_flight + {1'b0, rows_read_go} - {1'b0, rows_read_pipe[READ_LAT-1]};

      if (beat_pop) rows_sent_beat <= beat_last ? {RDR_DOPPLER_W{1'b0}} : rows_sent_beat + 1'b1;
      if (beat_last) rows_sent <= rows_sent + 1'b1;
      pow_row_free <= beat_last;
    end
  end

  // Issue row commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_wr_valid   <= 1'b0;
      rows_commanded <= {ROW_COUNT_W{1'b0}};
    end else if (rows_clear) begin
      pow_wr_valid   <= 1'b0;
      rows_commanded <= {ROW_COUNT_W{1'b0}};
    end else begin
      if (rows_cmd_next) begin
        pow_wr_valid   <= 1'b1;
        rows_commanded <= rows_commanded + 1'b1;
      end else if (rows_cmd_take) begin
        pow_wr_valid <= 1'b0;
      end
    end
  end

  // Step the row address
  always @(posedge clk) begin
    if (rows_clear)
      pow_wr_addr <= cfg_map_addr - {{(RDR_AXI_ADDR_W - RDR_MAP_PITCH_W) {1'b0}}, cfg_pitch};
    else if (rows_cmd_next)
      pow_wr_addr <= pow_wr_addr + {{(RDR_AXI_ADDR_W - RDR_MAP_PITCH_W) {1'b0}}, cfg_pitch};
  end

  // Lane memory per channel
  wire [LANE_ADDR_W-1:0] lane_wr_addr = {1'b0, rows_wr_half, rows_wr_pixel};
  wire [LANE_ADDR_W-1:0] lane_rd_addr = {1'b0, rows_read[0], rows_read_pixel};
  wire [RDR_CMAX*RDR_LOG_W-1:0] lane_rd_data;
  reg [RDR_CMAX*RDR_LOG_W-1:0] lane_data_s2;
  reg [RDR_AXI_DATA_W-1:0] beat_word;

  genvar lane;
  generate
    for (lane = 0; lane < RDR_CMAX; lane = lane + 1) begin : g_lane
      wf_sram_dp #(
          .DEPTH (LANE_DEPTH),
          .ADDR_W(LANE_ADDR_W),
          .WIDTH (RDR_LOG_W)
      ) u_lane (
          .clk    (clk),
          .wr_en  (rows_wr_en && (rows_wr_lane == lane)),
          .wr_addr(lane_wr_addr),
          .wr_data(rows_wr_value),
          .rd_en  (rows_read_go),
          .rd_addr(lane_rd_addr),
          .rd_data(lane_rd_data[lane*RDR_LOG_W+:RDR_LOG_W])
      );
    end
  endgenerate

  // Register the macro outputs
  always @(posedge clk) begin
    lane_data_s2 <= lane_rd_data;
  end

  // Pack the pixel word
  always @(*) begin
    beat_word = {RDR_AXI_DATA_W{1'b0}};
    for (lane_index = 0; lane_index < RDR_CMAX; lane_index = lane_index + 1) begin
      if (lane_index < cfg_lanes) begin
        if (cfg_map16) beat_word[lane_index*16+:16] = lane_data_s2[lane_index*RDR_LOG_W+:16];
        else beat_word[lane_index*8+:8] = lane_data_s2[lane_index*RDR_LOG_W+:8];
      end
    end
  end

  // Hold beats for the write engine
  /* verilator lint_off PINCONNECTEMPTY */
  wf_fifo #(
      .WIDTH(RDR_AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beats (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (rows_clear),
      .wr_valid(rows_read_pipe[READ_LAT-1]),
      .wr_ready(),
      .wr_data (beat_word),
      .rd_valid(beat_valid),
      .rd_ready(dma_pow_wdata_ready),
      .rd_data (beat_data),
      .level   (beat_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pow_wdata_valid = beat_valid;
  assign pow_wdata = beat_data;

endmodule
