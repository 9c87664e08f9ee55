// Radar sequencer checker

module wf_rdr_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_push,
    input logic        reg_block,
    input logic        seq_push_refused,
    input logic        seq_drain,
    input logic [ 1:0] queue_level,
    input logic        frame_start,
    input logic        head_report,
    input logic        frame_running,
    input logic [ 2:0] frame_pass,
    input logic        seq_rd_valid,
    input logic        dma_rd_ready,
    input logic [31:0] seq_rd_addr,
    input logic [ 7:0] seq_rd_beats,
    input logic [ 1:0] seq_rd_dest,
    input logic        seq_wr_valid,
    input logic        dma_seq_wr_ready,
    input logic [31:0] seq_wr_addr,
    input logic        seq_wdata_valid,
    input logic        dma_seq_wdata_ready,
    input logic [63:0] seq_wdata,
    input logic        dma_wr_idle,
    input logic        dma_idle,
    input logic        seq_dma_flush,
    input logic        seq_clear,
    input logic        seq_win_load,
    input logic        seq_range_start,
    input logic        seq_doppler_start,
    input logic        seq_cfar_start,
    input logic [ 3:0] seq_fft_log2m,
    input logic [ 7:0] seq_fft_mask,
    input logic        fft_busy,
    input logic        chirp_tick,
    input logic        reg_credit_clr,
    input logic        credit_take,
    input logic        drain_clear,
    input logic [ 6:0] frame_unused_credits,
    input logic [15:0] seq_credit_count,
    input logic [15:0] seq_credit_debt,
    input logic        seq_ev_frame,
    input logic        seq_ev_error,
    input logic        seq_ev_abort
);

  localparam logic [1:0] DEST_DESC = 2'd0;
  localparam logic [2:0] PASS_NONE = 3'd0;
  localparam logic [2:0] PASS_WIN = 3'd1;
  localparam logic [2:0] PASS_RANGE = 3'd2;
  localparam logic [2:0] PASS_DOPPLER = 3'd3;
  localparam logic [2:0] PASS_CFAR = 3'd4;
  localparam logic [2:0] PASS_STATUS = 3'd5;

  // Check queue and push rules
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 2'd2)
  else $error("wf_rdr_seq_chk: queue holds more than two frames");

  a_refused_only_push :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_refused |-> reg_push)
  else $error("wf_rdr_seq_chk: refusal without a push");

  a_refuse_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_push && (reg_block || seq_drain) |-> seq_push_refused)
  else $error("wf_rdr_seq_chk: push accepted while blocked");

  a_refuse_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_push && queue_level == 2'd2 && !frame_start |-> seq_push_refused)
  else $error("wf_rdr_seq_chk: push accepted into a full queue");

  a_push_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_push && !seq_push_refused && !frame_start |=> queue_level == $past(
      queue_level
  ) + 2'd1)
  else $error("wf_rdr_seq_chk: accepted push not queued");

  a_refused_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_push && !frame_start && !head_report && !drain_clear |=>
      queue_level == $past(
      queue_level
  ))
  else $error("wf_rdr_seq_chk: queue level changed without push, start or discard");

  // Check frame order and first requests
  a_start_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !frame_running && dma_wr_idle)
  else $error("wf_rdr_seq_chk: frame started before the previous status response");

  a_reads_own_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rd_valid && seq_rd_dest != DEST_DESC |->
      frame_running && (frame_pass == PASS_WIN || frame_pass == PASS_RANGE))
  else $error("wf_rdr_seq_chk: frame read outside the window load and range pass");

  a_status_last :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wr_valid && !$past(
      seq_wr_valid
  ) |-> $past(
      dma_wr_idle
  ) && frame_pass == PASS_STATUS)
  else $error("wf_rdr_seq_chk: status record issued before earlier write responses");

  // Check pass order
  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pass != $past(
      frame_pass
  ) |-> frame_pass == $past(
      frame_pass
  ) + 3'd1 || frame_pass == PASS_NONE)
  else $error("wf_rdr_seq_chk: pass skipped or went back");

  a_pass_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!seq_win_load || frame_pass == PASS_WIN) && (!seq_range_start || frame_pass == PASS_RANGE) &&
      (!seq_doppler_start || frame_pass == PASS_DOPPLER) &&
      (!seq_cfar_start || frame_pass == PASS_CFAR))
  else $error("wf_rdr_seq_chk: pass start outside its pass");

  a_fft_config_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      seq_fft_log2m
  ) || !$stable(
      seq_fft_mask
  ) |-> $past(
      !fft_busy
  ))
  else $error("wf_rdr_seq_chk: FFT size or mask changed while the FFT held samples");

  // Hold commands while stalled
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || seq_dma_flush)
      seq_rd_valid && !dma_rd_ready |=> seq_dma_flush || (seq_rd_valid && $stable(
      seq_rd_addr
  ) && $stable(
      seq_rd_beats
  ) && $stable(
      seq_rd_dest
  )))
  else $error("wf_rdr_seq_chk: read command changed while waiting");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || seq_dma_flush)
      seq_wr_valid && !dma_seq_wr_ready |=> seq_dma_flush || (seq_wr_valid && $stable(
      seq_wr_addr
  )))
  else $error("wf_rdr_seq_chk: status command changed while waiting");

  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n || seq_dma_flush)
      seq_wdata_valid && !dma_seq_wdata_ready |=> seq_dma_flush ||
      (seq_wdata_valid && $stable(
      seq_wdata
  )))
  else $error("wf_rdr_seq_chk: status beat changed while waiting");

  // Check the drain
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_clear |-> dma_idle && seq_dma_flush)
  else $error("wf_rdr_seq_chk: clear before every burst retired");

  a_one_report :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_ev_error && seq_ev_abort))
  else $error("wf_rdr_seq_chk: error and abort reported together");

  // An abort in the cycle of the last status response starts its drain as
  // the frame's completion is reported, one cycle later.
  a_frame_not_failed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ev_frame |-> !$past(seq_drain))
  else $error("wf_rdr_seq_chk: frame completed inside a drain");

  // Predict credits from a signed balance of ticks
  // The balance is COUNT - DEBT, and a counter never holds both.
  logic signed [18:0] balance;
  logic signed [18:0] balance_next;
  logic [15:0] count_next;
  logic [15:0] debt_next;
  logic expect_valid;

  assign balance = $signed({3'd0, seq_credit_count}) - $signed({3'd0, seq_credit_debt});

  always_comb begin
    balance_next = balance + (chirp_tick ? 19'sd1 : 19'sd0) - (credit_take ? 19'sd1 : 19'sd0) -
        (drain_clear ? $signed({12'd0, frame_unused_credits}) : 19'sd0);
    if (balance_next > 19'sd65535) balance_next = 19'sd65535;
    if (balance_next < -19'sd65535) balance_next = -19'sd65535;
    count_next = balance_next > 0 ? balance_next[15:0] : 16'd0;
    debt_next  = balance_next < 0 ? 16'(-balance_next) : 16'd0;
    if (reg_credit_clr) begin
      count_next = 16'd0;
      debt_next  = 16'd0;
    end
  end

  logic [15:0] count_expect;
  logic [15:0] debt_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
      count_expect <= 16'd0;
      debt_expect  <= 16'd0;
    end else begin
      expect_valid <= 1'b1;
      count_expect <= count_next;
      debt_expect  <= debt_next;
    end
  end

  a_credit_math :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid |-> seq_credit_count == count_expect && seq_credit_debt == debt_expect)
  else
    $error(
        "wf_rdr_seq_chk: credits %0d/%0d, expected %0d/%0d",
        seq_credit_count,
        seq_credit_debt,
        count_expect,
        debt_expect
    );

  a_credit_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_credit_count == 16'd0 || seq_credit_debt == 16'd0)
  else $error("wf_rdr_seq_chk: credits and debt both held");

  a_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> seq_credit_count != 16'd0)
  else $error("wf_rdr_seq_chk: credit taken from an empty counter");

endmodule

bind wf_rdr_seq wf_rdr_seq_chk u_wf_rdr_seq_chk (.*);
