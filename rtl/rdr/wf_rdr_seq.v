// Radar sequencer

module wf_rdr_seq (
    input wire clk,
    input wire rst_n,
    input wire chirp_tick,

    input  wire        reg_enable,
    input  wire        reg_abort,
    input  wire        reg_credit_clr,
    input  wire        reg_push,
    input  wire [31:0] reg_push_addr,
    input  wire        reg_block,
    output wire        seq_push_refused,
    output wire        seq_busy,
    output wire        seq_drain,
    output wire [ 1:0] seq_qlevel,
    output wire [ 2:0] seq_pass,
    output wire        seq_axi_idle,
    output reg         seq_ev_frame,
    output reg         seq_ev_error,
    output reg         seq_ev_abort,
    output reg  [ 7:0] seq_err_code,
    output reg  [ 7:0] seq_err_field,
    output reg  [ 2:0] seq_err_pass,
    output reg  [ 7:0] seq_err_frame,
    output wire [15:0] seq_credit_count,
    output wire [15:0] seq_credit_debt,

    output wire        seq_rd_valid,
    input  wire        dma_rd_ready,
    output wire [31:0] seq_rd_addr,
    output wire [ 7:0] seq_rd_beats,
    output wire [ 1:0] seq_rd_dest,
    input  wire        dma_rd_data_valid,
    input  wire [63:0] dma_rd_data,
    input  wire [ 1:0] dma_rd_data_dest,
    input  wire        dma_rd_data_last,
    output wire        seq_rd_data_ready,
    input  wire        dma_rd_err,
    input  wire [ 1:0] dma_rd_err_dest,
    output wire        seq_wr_valid,
    input  wire        dma_seq_wr_ready,
    output wire [31:0] seq_wr_addr,
    output wire        seq_wdata_valid,
    input  wire        dma_seq_wdata_ready,
    output wire [63:0] seq_wdata,
    input  wire        dma_wr_idle,
    input  wire        dma_wr_err,
    input  wire        dma_idle,
    output wire        seq_dma_flush,

    output wire [639:0] seq_desc,
    output wire         seq_clear,
    output wire         seq_win_load,
    input  wire         win_load_done,
    output wire         seq_range_start,
    input  wire         cube_range_done,
    output wire         seq_doppler_start,
    input  wire         pow_doppler_done,
    output wire         seq_cfar_start,
    input  wire         cfar_done,
    input  wire         ang_done,
    output wire [  3:0] seq_fft_log2m,
    output wire [  7:0] seq_fft_mask,
    input  wire         fft_busy,
    input  wire [  4:0] fft_sat_count,
    input  wire [  1:0] win_sat_count,
    input  wire [ 15:0] cfar_found,
    input  wire [  8:0] ang_written,

    output wire seq_dma_en,
    output wire seq_win_en,
    output wire seq_fft_en,
    output wire seq_cube_en,
    output wire seq_pow_en,
    output wire seq_cfar_en,
    output wire seq_ang_en
);

  // Shared tables define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] DRAIN_IDLE = 2'd0;
  localparam [1:0] DRAIN_FLUSH = 2'd1;
  localparam [1:0] DRAIN_CLEAR = 2'd2;

  // Cycles the flush is held before dma_idle is trusted
  localparam [1:0] FLUSH_MIN = 2'd2;

  // The read engine delivers the beats of each command in order, so the
  // sequencer never needs to hold a descriptor beat back.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = dma_rd_data_last;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [1:0] drain_state;
  reg [1:0] flush_count;
  reg drain_abort;
  reg [7:0] drain_code;
  reg rd_lock;
  reg rd_lock_fetch;

  wire queue_push_refused;
  wire [1:0] queue_level;

  // ERR_INFO keeps only the low byte of a frame number
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] queue_next_frame;
  wire [31:0] frame_number;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_valid;
  wire [31:0] head_frame;
  wire head_checked;
  wire head_failed;
  wire [7:0] head_code;
  wire [7:0] head_field;
  wire [639:0] head_desc;
  wire fetch_active;
  wire fetch_rd_valid;
  wire fetch_rd_ready;
  wire [31:0] fetch_rd_addr;

  wire frame_running;
  wire [2:0] frame_pass;
  wire frame_done;
  wire [6:0] frame_unused_credits;
  wire pass_rd_valid;
  wire pass_rd_ready;
  wire [31:0] pass_rd_addr;
  wire [7:0] pass_rd_beats;
  wire [1:0] pass_rd_dest;
  wire credit_avail;
  wire credit_take;
  wire credit_ovf;

  // Detect drain triggers
  wire drain_active = drain_state != DRAIN_IDLE;
  wire drain_clear = drain_state == DRAIN_CLEAR;
  wire run_rd_err = frame_running && dma_rd_err && (dma_rd_err_dest != RDR_DEST_DESC);
  wire run_wr_err = frame_running && dma_wr_err;
  wire drain_trigger = !drain_active && (reg_abort || run_rd_err || run_wr_err || credit_ovf);

  // Start a frame or report its descriptor failure
  wire head_ready = head_valid && head_checked && reg_enable && !frame_running && !drain_active &&
      !drain_trigger && !reg_block;
  wire frame_start = head_ready && !head_failed;
  wire head_report = head_ready && head_failed;
  wire push_block = drain_active || reg_block || seq_ev_error || seq_ev_abort || head_report;

  wf_rdr_seq_queue u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_clear         (seq_clear),
      .reg_enable        (reg_enable),
      .reg_push          (reg_push),
      .reg_push_addr     (reg_push_addr),
      .push_block        (push_block),
      .queue_pop         (frame_start),
      .queue_discard     (head_report || drain_clear),
      .fetch_hold        (drain_active),
      .queue_push_refused(queue_push_refused),
      .queue_level       (queue_level),
      .queue_next_frame  (queue_next_frame),
      .head_valid        (head_valid),
      .head_frame        (head_frame),
      .head_checked      (head_checked),
      .head_failed       (head_failed),
      .head_code         (head_code),
      .head_field        (head_field),
      .head_desc         (head_desc),
      .fetch_active      (fetch_active),
      .fetch_rd_valid    (fetch_rd_valid),
      .fetch_rd_ready    (fetch_rd_ready),
      .fetch_rd_addr     (fetch_rd_addr),
      .dma_rd_data_valid (dma_rd_data_valid),
      .dma_rd_data       (dma_rd_data),
      .dma_rd_data_dest  (dma_rd_data_dest),
      .dma_rd_err        (dma_rd_err),
      .dma_rd_err_dest   (dma_rd_err_dest)
  );

  wf_rdr_seq_pass u_pass (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_clear           (seq_clear),
      .pass_hold           (drain_active),
      .frame_start         (frame_start),
      .start_desc          (head_desc),
      .start_frame         (head_frame),
      .seq_desc            (seq_desc),
      .frame_number        (frame_number),
      .frame_running       (frame_running),
      .frame_pass          (frame_pass),
      .frame_done          (frame_done),
      .frame_unused_credits(frame_unused_credits),
      .pass_rd_valid       (pass_rd_valid),
      .pass_rd_ready       (pass_rd_ready),
      .pass_rd_addr        (pass_rd_addr),
      .pass_rd_beats       (pass_rd_beats),
      .pass_rd_dest        (pass_rd_dest),
      .credit_avail        (credit_avail),
      .credit_take         (credit_take),
      .seq_win_load        (seq_win_load),
      .seq_range_start     (seq_range_start),
      .seq_doppler_start   (seq_doppler_start),
      .seq_cfar_start      (seq_cfar_start),
      .win_load_done       (win_load_done),
      .cube_range_done     (cube_range_done),
      .pow_doppler_done    (pow_doppler_done),
      .cfar_done           (cfar_done),
      .ang_done            (ang_done),
      .fft_busy            (fft_busy),
      .seq_fft_log2m       (seq_fft_log2m),
      .seq_fft_mask        (seq_fft_mask),
      .fft_sat_count       (fft_sat_count),
      .win_sat_count       (win_sat_count),
      .cfar_found          (cfar_found),
      .ang_written         (ang_written),
      .seq_wr_valid        (seq_wr_valid),
      .dma_seq_wr_ready    (dma_seq_wr_ready),
      .seq_wr_addr         (seq_wr_addr),
      .seq_wdata_valid     (seq_wdata_valid),
      .dma_seq_wdata_ready (dma_seq_wdata_ready),
      .seq_wdata           (seq_wdata),
      .dma_wr_idle         (dma_wr_idle),
      .dma_wr_err          (dma_wr_err)
  );

  wf_rdr_seq_credit u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .chirp_tick   (chirp_tick),
      .credit_clr   (reg_credit_clr),
      .credit_take  (credit_take),
      .credit_settle(drain_clear),
      .credit_unused(frame_unused_credits),
      .credit_count (seq_credit_count),
      .credit_debt  (seq_credit_debt),
      .credit_avail (credit_avail),
      .credit_ovf   (credit_ovf)
  );

  // Share the read command port
  // A command once presented keeps the port until it is taken.
  wire grant_fetch = rd_lock ? rd_lock_fetch : fetch_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lock       <= 1'b0;
      rd_lock_fetch <= 1'b0;
    end else begin
      rd_lock       <= seq_rd_valid && !dma_rd_ready;
      rd_lock_fetch <= grant_fetch;
    end
  end

  assign seq_rd_valid      = grant_fetch ? fetch_rd_valid : pass_rd_valid;
  assign seq_rd_addr       = grant_fetch ? fetch_rd_addr : pass_rd_addr;
  assign seq_rd_beats      = grant_fetch ? RDR_DESC_BEATS[7:0] : pass_rd_beats;
  assign seq_rd_dest       = grant_fetch ? RDR_DEST_DESC : pass_rd_dest;
  assign fetch_rd_ready    = grant_fetch && dma_rd_ready;
  assign pass_rd_ready     = !grant_fetch && dma_rd_ready;
  assign seq_rd_data_ready = 1'b1;

  // Run the drain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state <= DRAIN_IDLE;
      flush_count <= 2'd0;
      drain_abort <= 1'b0;
      drain_code  <= RDR_ERR_NONE;
    end else begin
      case (drain_state)
        DRAIN_IDLE: begin
          flush_count <= 2'd0;
          if (drain_trigger) begin
            drain_state <= DRAIN_FLUSH;
            drain_abort <= reg_abort;
            if (run_rd_err) drain_code <= RDR_ERR_RD;
            else if (run_wr_err) drain_code <= RDR_ERR_WR;
            else drain_code <= RDR_ERR_CREDIT_OVF;
          end
        end
        DRAIN_FLUSH: begin
          if (reg_abort) drain_abort <= 1'b1;
          if (flush_count != FLUSH_MIN) flush_count <= flush_count + 2'd1;
          else if (dma_idle) drain_state <= DRAIN_CLEAR;
        end
        default: drain_state <= DRAIN_IDLE;
      endcase
    end
  end

  // Report events
  // An abort in the clear cycle still turns the report into an abort.
  wire report_abort = drain_clear && (drain_abort || reg_abort);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ev_frame  <= 1'b0;
      seq_ev_error  <= 1'b0;
      seq_ev_abort  <= 1'b0;
      seq_err_code  <= RDR_ERR_NONE;
      seq_err_field <= RDR_FIELD_NONE;
      seq_err_pass  <= RDR_PASS_NONE;
      seq_err_frame <= 8'd0;
    end else begin
      seq_ev_frame <= frame_done;
      seq_ev_error <= head_report || (drain_clear && !report_abort);
      seq_ev_abort <= report_abort;
      if (head_report) begin
        seq_err_code  <= head_code;
        seq_err_field <= head_field;
        seq_err_pass  <= RDR_PASS_NONE;
        seq_err_frame <= head_frame[7:0];
      end else if (drain_clear) begin
        seq_err_code  <= report_abort ? RDR_ERR_ABORT : drain_code;
        seq_err_field <= RDR_FIELD_NONE;
        seq_err_pass  <= frame_running ? frame_pass : RDR_PASS_NONE;
        if (frame_running) seq_err_frame <= frame_number[7:0];
        else if (head_valid && report_abort) seq_err_frame <= head_frame[7:0];
        else seq_err_frame <= queue_next_frame[7:0];
      end
    end
  end

  // Drive status
  assign seq_push_refused = queue_push_refused;
  assign seq_busy = frame_running || (queue_level != 2'd0);
  assign seq_drain = drain_active;
  assign seq_qlevel = queue_level;
  assign seq_pass = frame_pass;
  assign seq_axi_idle = dma_idle;
  assign seq_dma_flush = drain_active;
  assign seq_clear = drain_clear;

  // Enable unit clocks by pass
  wire pass_win = frame_pass == RDR_PASS_WIN;
  wire pass_range = frame_pass == RDR_PASS_RANGE;
  wire pass_doppler = frame_pass == RDR_PASS_DOPPLER;
  wire pass_cfar = frame_pass == RDR_PASS_CFAR;

  assign seq_dma_en  = frame_running || fetch_active || drain_active;
  assign seq_win_en  = pass_win || pass_range || pass_doppler || pass_cfar;
  assign seq_fft_en  = pass_range || pass_doppler || pass_cfar;
  assign seq_cube_en = pass_range || pass_doppler || pass_cfar;
  assign seq_pow_en  = pass_doppler || pass_cfar;
  assign seq_cfar_en = pass_cfar;
  assign seq_ang_en  = pass_cfar;

endmodule
