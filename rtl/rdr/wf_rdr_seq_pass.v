// Radar frame pass sequencer

module wf_rdr_seq_pass (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_clear,
    input  wire         pass_hold,
    input  wire         frame_start,
    input  wire [639:0] start_desc,
    input  wire [ 31:0] start_frame,
    output reg  [639:0] seq_desc,
    output reg  [ 31:0] frame_number,
    output wire         frame_running,
    output reg  [  2:0] frame_pass,
    output wire         frame_done,
    output wire [  6:0] frame_unused_credits,

    output wire        pass_rd_valid,
    input  wire        pass_rd_ready,
    output reg  [31:0] pass_rd_addr,
    output reg  [ 7:0] pass_rd_beats,
    output reg  [ 1:0] pass_rd_dest,
    input  wire        credit_avail,
    output wire        credit_take,

    output reg         seq_win_load,
    output reg         seq_range_start,
    output reg         seq_doppler_start,
    output reg         seq_cfar_start,
    input  wire        win_load_done,
    input  wire        cube_range_done,
    input  wire        pow_doppler_done,
    input  wire        cfar_done,
    input  wire        ang_done,
    input  wire        fft_busy,
    output reg  [ 3:0] seq_fft_log2m,
    output reg  [ 7:0] seq_fft_mask,
    input  wire [ 4:0] fft_sat_count,
    input  wire [ 1:0] win_sat_count,
    input  wire [15:0] cfar_found,
    input  wire [ 8:0] ang_written,

    output wire        seq_wr_valid,
    input  wire        dma_seq_wr_ready,
    output wire [31:0] seq_wr_addr,
    output wire        seq_wdata_valid,
    input  wire        dma_seq_wdata_ready,
    output reg  [63:0] seq_wdata,
    input  wire        dma_wr_idle,
    input  wire        dma_wr_err
);

  // Shared tables define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WIN_RANGE = 4'd1;
  localparam [3:0] ST_WIN_DOPPLER = 4'd2;
  localparam [3:0] ST_WIN_WAIT = 4'd3;
  localparam [3:0] ST_RANGE_CFG = 4'd4;
  localparam [3:0] ST_RANGE = 4'd5;
  localparam [3:0] ST_RANGE_WAIT = 4'd6;
  localparam [3:0] ST_DOPPLER_CFG = 4'd7;
  localparam [3:0] ST_DOPPLER = 4'd8;
  localparam [3:0] ST_CFAR_CFG = 4'd9;
  localparam [3:0] ST_CFAR = 4'd10;
  localparam [3:0] ST_STAT_WAIT = 4'd11;
  localparam [3:0] ST_STAT_CMD = 4'd12;
  localparam [3:0] ST_STAT_DATA = 4'd13;
  localparam [3:0] ST_STAT_RESP = 4'd14;

  // Cycles to let the write engine's idle flag follow a handover
  localparam [1:0] SETTLE_CYCLES = 2'd2;

  localparam [31:0] SAT_MAX = 32'hFFFF_FFFF;

  reg [3:0] state;
  reg [6:0] chirp;
  reg [2:0] chan;
  reg chirp_paid;
  reg [6:0] credits_taken;
  reg [31:0] chirp_addr;
  reg [1:0] settle;
  reg [1:0] beat;
  reg range_seen;
  reg doppler_seen;
  reg cfar_seen;
  reg ang_seen;
  reg [31:0] frame_cycles;
  reg [31:0] cyc_range;
  reg [31:0] cyc_doppler;
  reg [31:0] cyc_cfar;
  reg [31:0] cyc_angle;
  reg [5:0] sat_step;
  reg [31:0] sat_total;

  // Extract running frame fields
  wire [3:0] log2n = `RDR_DESC_FIELD(seq_desc, RDR_W_SHAPE, RDR_SHAPE_LOG2N_LSB, 4);
  wire [3:0] log2d = `RDR_DESC_FIELD(seq_desc, RDR_W_SHAPE, RDR_SHAPE_LOG2D_LSB, 4);
  wire [2:0] chans = `RDR_DESC_FIELD(seq_desc, RDR_W_SHAPE, RDR_SHAPE_C_LSB, RDR_SHAPE_C_W);
  wire cplx = `RDR_DESC_BIT(seq_desc, RDR_W_SHAPE, RDR_SHAPE_CPLX_BIT);
  wire tick_mode = `RDR_DESC_BIT(seq_desc, RDR_W_SHAPE, RDR_SHAPE_TICK_BIT);
  wire [2:0] log2na = `RDR_DESC_FIELD(seq_desc, RDR_W_SHAPE, RDR_SHAPE_LOG2NA_LSB, 3);
  wire [31:0] adc_addr = `RDR_DESC_FIELD(seq_desc, RDR_W_ADC_ADDR, 0, 32);
  wire [31:0] chirp_pitch = `RDR_DESC_FIELD(seq_desc, RDR_W_CHIRP_PITCH, 0, 32);
  wire [31:0] chan_pitch = `RDR_DESC_FIELD(seq_desc, RDR_W_CHAN_PITCH, 0, 32);
  wire [31:0] dwin_addr = `RDR_DESC_FIELD(seq_desc, RDR_W_DWIN_ADDR, 0, 32);
  wire [31:0] stat_addr = `RDR_DESC_FIELD(seq_desc, RDR_W_STAT_ADDR, 0, 32);
  wire [7:0] rmask = `RDR_DESC_FIELD(seq_desc, RDR_W_SCALE, RDR_SCALE_RMASK_LSB, RDR_SCALE_MASK_W);
  wire [7:0] dmask = `RDR_DESC_FIELD(seq_desc, RDR_W_SCALE, RDR_SCALE_DMASK_LSB, RDR_SCALE_MASK_W);
  wire [7:0] amask = `RDR_DESC_FIELD(seq_desc, RDR_W_SCALE, RDR_SCALE_AMASK_LSB, RDR_SCALE_MASK_W);

  // Size commands in beats
  wire [3:0] start_log2n = `RDR_DESC_FIELD(start_desc, RDR_W_SHAPE, RDR_SHAPE_LOG2N_LSB, 4);
  wire [31:0] start_rwin_addr = `RDR_DESC_FIELD(start_desc, RDR_W_RWIN_ADDR, 0, 32);
  wire [7:0] range_table_beats = 8'd1 << (log2n - 4'd2);
  wire [7:0] doppler_table_beats = 8'd1 << (log2d - 4'd2);
  wire [7:0] chirp_beats = cplx ? (8'd1 << (log2n - 4'd1)) : range_table_beats;
  wire [6:0] chirps = 7'd1 << log2d;
  wire last_chan = chan == chans - 3'd1;
  wire last_chirp = chirp == chirps - 7'd1;

  // Issue pass commands
  wire win_state = (state == ST_WIN_RANGE) || (state == ST_WIN_DOPPLER);
  wire range_need_credit = tick_mode && (chan == 3'd0) && !chirp_paid;
  wire range_issue = (state == ST_RANGE) && !range_need_credit;
  wire rd_fire = pass_rd_valid && pass_rd_ready;

  assign pass_rd_valid = !pass_hold && (win_state || range_issue);
  assign credit_take   = !pass_hold && (state == ST_RANGE) && range_need_credit && credit_avail;

  // Detect pass ends
  wire stat_settled = settle == SETTLE_CYCLES;
  wire cfar_pass_over = (cfar_seen || cfar_done) && (ang_seen || ang_done);
  wire stat_cmd_fire = seq_wr_valid && dma_seq_wr_ready;
  wire stat_beat_fire = seq_wdata_valid && dma_seq_wdata_ready;
  wire complete = !pass_hold && (state == ST_STAT_RESP) && stat_settled && dma_wr_idle &&
      !dma_wr_err;

  // Step the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      chirp         <= 7'd0;
      chan          <= 3'd0;
      chirp_paid    <= 1'b0;
      credits_taken <= 7'd0;
      chirp_addr    <= 32'd0;
      pass_rd_addr  <= 32'd0;
      pass_rd_beats <= 8'd0;
      pass_rd_dest  <= RDR_DEST_WIN;
      settle        <= 2'd0;
      beat          <= 2'd0;
      seq_fft_log2m <= RDR_LOG2_NMAX[3:0];
      seq_fft_mask  <= 8'd0;
      frame_number  <= 32'd0;
      seq_desc      <= {RDR_DESC_W{1'b0}};
    end else if (seq_clear) begin
      state         <= ST_IDLE;
      chirp         <= 7'd0;
      chan          <= 3'd0;
      chirp_paid    <= 1'b0;
      credits_taken <= 7'd0;
      settle        <= 2'd0;
      beat          <= 2'd0;
    end else if (!pass_hold) begin
      case (state)
        ST_IDLE: begin
          if (frame_start) begin
            seq_desc <= start_desc;
            frame_number <= start_frame;
            credits_taken <= 7'd0;
            state <= ST_WIN_RANGE;
            pass_rd_addr <= start_rwin_addr;
            pass_rd_beats <= 8'd1 << (start_log2n - 4'd2);
            pass_rd_dest <= RDR_DEST_WIN;
          end
        end
        ST_WIN_RANGE: begin
          if (rd_fire) begin
            state         <= ST_WIN_DOPPLER;
            pass_rd_addr  <= dwin_addr;
            pass_rd_beats <= doppler_table_beats;
          end
        end
        ST_WIN_DOPPLER: begin
          if (rd_fire) state <= ST_WIN_WAIT;
        end
        ST_WIN_WAIT: begin
          if (win_load_done) state <= ST_RANGE_CFG;
        end
        ST_RANGE_CFG: begin
          if (!fft_busy) begin
            seq_fft_log2m <= log2n;
            seq_fft_mask  <= rmask;
            state         <= ST_RANGE;
            chirp         <= 7'd0;
            chan          <= 3'd0;
            chirp_paid    <= 1'b0;
            chirp_addr    <= adc_addr;
            pass_rd_addr  <= adc_addr;
            pass_rd_beats <= chirp_beats;
            pass_rd_dest  <= RDR_DEST_ADC;
          end
        end
        ST_RANGE: begin
          if (credit_take) begin
            chirp_paid    <= 1'b1;
            credits_taken <= credits_taken + 7'd1;
          end
          if (rd_fire) begin
            if (last_chan) begin
              chan         <= 3'd0;
              chirp        <= chirp + 7'd1;
              chirp_paid   <= 1'b0;
              chirp_addr   <= chirp_addr + chirp_pitch;
              pass_rd_addr <= chirp_addr + chirp_pitch;
              if (last_chirp) state <= ST_RANGE_WAIT;
            end else begin
              chan         <= chan + 3'd1;
              pass_rd_addr <= pass_rd_addr + chan_pitch;
            end
          end
        end
        ST_RANGE_WAIT: begin
          if (range_seen || cube_range_done) state <= ST_DOPPLER_CFG;
        end
        ST_DOPPLER_CFG: begin
          if (!fft_busy) begin
            seq_fft_log2m <= log2d;
            seq_fft_mask  <= dmask;
            state         <= ST_DOPPLER;
          end
        end
        ST_DOPPLER: begin
          if (doppler_seen || pow_doppler_done) state <= ST_CFAR_CFG;
        end
        ST_CFAR_CFG: begin
          if (!fft_busy) begin
            seq_fft_log2m <= {1'b0, log2na};
            seq_fft_mask  <= amask;
            state         <= ST_CFAR;
          end
        end
        ST_CFAR: begin
          if (cfar_pass_over) begin
            state  <= ST_STAT_WAIT;
            settle <= 2'd0;
          end
        end
        ST_STAT_WAIT: begin
          if (!stat_settled) settle <= settle + 2'd1;
          else if (dma_wr_idle) state <= ST_STAT_CMD;
        end
        ST_STAT_CMD: begin
          beat <= 2'd0;
          if (stat_cmd_fire) state <= ST_STAT_DATA;
        end
        ST_STAT_DATA: begin
          settle <= 2'd0;
          if (stat_beat_fire) begin
            beat <= beat + 2'd1;
            if (beat == 2'd3) state <= ST_STAT_RESP;
          end
        end
        ST_STAT_RESP: begin
          if (!stat_settled) settle <= settle + 2'd1;
          else if (complete) state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Pulse the pass starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_win_load      <= 1'b0;
      seq_range_start   <= 1'b0;
      seq_doppler_start <= 1'b0;
      seq_cfar_start    <= 1'b0;
    end else begin
      seq_win_load      <= !seq_clear && !pass_hold && (state == ST_IDLE) && frame_start;
      seq_range_start   <= !seq_clear && !pass_hold && (state == ST_RANGE_CFG) && !fft_busy;
      seq_doppler_start <= !seq_clear && !pass_hold && (state == ST_DOPPLER_CFG) && !fft_busy;
      seq_cfar_start    <= !seq_clear && !pass_hold && (state == ST_CFAR_CFG) && !fft_busy;
    end
  end

  // Keep the done pulses that arrive ahead of their wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_seen   <= 1'b0;
      doppler_seen <= 1'b0;
      cfar_seen    <= 1'b0;
      ang_seen     <= 1'b0;
    end else if (seq_clear || (frame_start && (state == ST_IDLE))) begin
      range_seen   <= 1'b0;
      doppler_seen <= 1'b0;
      cfar_seen    <= 1'b0;
      ang_seen     <= 1'b0;
    end else if (frame_running) begin
      if (cube_range_done) range_seen <= 1'b1;
      if (pow_doppler_done) doppler_seen <= 1'b1;
      if (cfar_done) cfar_seen <= 1'b1;
      if (ang_done) ang_seen <= 1'b1;
    end
  end

  // Time the passes
  // With no record the angle pass ends with the CFAR pass, whatever cycle
  // the angle unit reports it in.
  wire [31:0] angle_end = (ang_written != 9'd0) ? frame_cycles : (cfar_seen ? cyc_cfar : frame_cycles);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycles <= 32'd0;
      cyc_range    <= 32'd0;
      cyc_doppler  <= 32'd0;
      cyc_cfar     <= 32'd0;
      cyc_angle    <= 32'd0;
    end else if ((state == ST_IDLE) && frame_start) begin
      frame_cycles <= 32'd0;
      cyc_range    <= 32'd0;
      cyc_doppler  <= 32'd0;
      cyc_cfar     <= 32'd0;
      cyc_angle    <= 32'd0;
    end else if (frame_running) begin
      frame_cycles <= frame_cycles + 32'd1;
      if (cube_range_done && !range_seen) cyc_range <= frame_cycles;
      if (pow_doppler_done && !doppler_seen) cyc_doppler <= frame_cycles;
      if (cfar_done && !cfar_seen) cyc_cfar <= frame_cycles;
      if (ang_done && !ang_seen) cyc_angle <= angle_end;
    end
  end

  // Count saturations
  // The per-cycle counts are summed in a register first to keep the 32-bit
  // add and its saturation in a stage of their own.
  wire [32:0] sat_sum = {1'b0, sat_total} + {27'd0, sat_step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_step  <= 6'd0;
      sat_total <= 32'd0;
    end else if ((state == ST_IDLE) && frame_start) begin
      sat_step  <= 6'd0;
      sat_total <= 32'd0;
    end else begin
      sat_step  <= frame_running ? ({1'b0, fft_sat_count} + {4'd0, win_sat_count}) : 6'd0;
      sat_total <= sat_sum[32] ? SAT_MAX : sat_sum[31:0];
    end
  end

  // Build status record beats
  always @(*) begin
    case (beat)
      2'd0: seq_wdata = {{7'd0, ang_written}, cfar_found, frame_number};
      2'd1: seq_wdata = {{24'd0, RDR_ERR_NONE}, sat_total};
      2'd2: seq_wdata = {cyc_doppler, cyc_range};
      default: seq_wdata = {cyc_angle, cyc_cfar};
    endcase
  end

  assign seq_wr_valid    = !pass_hold && (state == ST_STAT_CMD);
  assign seq_wr_addr     = stat_addr;
  assign seq_wdata_valid = !pass_hold && (state == ST_STAT_DATA);

  // Decode frame pass
  always @(*) begin
    case (state)
      ST_WIN_RANGE, ST_WIN_DOPPLER, ST_WIN_WAIT: frame_pass = RDR_PASS_WIN;
      ST_RANGE_CFG, ST_RANGE, ST_RANGE_WAIT: frame_pass = RDR_PASS_RANGE;
      ST_DOPPLER_CFG, ST_DOPPLER: frame_pass = RDR_PASS_DOPPLER;
      ST_CFAR_CFG, ST_CFAR: frame_pass = RDR_PASS_CFAR;
      ST_STAT_WAIT, ST_STAT_CMD, ST_STAT_DATA, ST_STAT_RESP: frame_pass = RDR_PASS_STATUS;
      default: frame_pass = RDR_PASS_NONE;
    endcase
  end

  assign frame_running = state != ST_IDLE;
  assign frame_done = complete;
  assign frame_unused_credits = (frame_running && tick_mode) ? (chirps - credits_taken) : 7'd0;

endmodule
