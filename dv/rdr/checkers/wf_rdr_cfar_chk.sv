// CFAR unit checker

module wf_rdr_cfar_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic        seq_cfar_start,
    input logic        det_push,
    input logic [ 8:0] det_level,
    input logic [ 8:0] cfg_maxdet,
    input logic        win_det_valid_s4,
    input logic [ 7:0] win_det_r_s4,
    input logic [ 5:0] win_det_d_s4,
    input logic        flag_word_full,
    input logic        win_flag_rd,
    input logic        cfar_det_valid,
    input logic        ang_det_ready,
    input logic [ 7:0] cfar_det_r,
    input logic [ 5:0] cfar_det_d,
    input logic [15:0] cfar_det_power,
    input logic [15:0] cfar_det_margin,
    input logic [15:0] cfar_found,
    input logic        cfar_done,
    input logic        cfar_busy
);

  localparam int FIFO_DEPTH = 256;

  logic chk_any;
  logic [13:0] chk_last;
  logic [9:0] chk_pushed;

  // Track the detections of the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_any    <= 1'b0;
      chk_last   <= 14'd0;
      chk_pushed <= 10'd0;
    end else if (seq_clear || seq_cfar_start) begin
      chk_any    <= 1'b0;
      chk_last   <= 14'd0;
      chk_pushed <= 10'd0;
    end else begin
      if (win_det_valid_s4) begin
        chk_any  <= 1'b1;
        chk_last <= {win_det_r_s4, win_det_d_s4};
      end
      if (det_push) chk_pushed <= chk_pushed + 1'b1;
    end
  end

  // Detections leave in order of r, then d
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      win_det_valid_s4 && chk_any |-> {win_det_r_s4, win_det_d_s4} > chk_last)
  else $error("wf_rdr_cfar_chk: detection r=%0d d=%0d out of order", win_det_r_s4, win_det_d_s4);

  // The detection FIFO never overflows and holds at most MAXDET
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      det_push |-> det_level < FIFO_DEPTH)
  else $error("wf_rdr_cfar_chk: detection FIFO full on a push");

  a_maxdet :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      det_push |-> chk_pushed < {1'b0, cfg_maxdet})
  else $error("wf_rdr_cfar_chk: more than MAXDET detections entered the FIFO");

  // Flag memory takes one access per cycle
  a_flag_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(flag_word_full && win_flag_rd))
  else $error("wf_rdr_cfar_chk: flag write and read in the same cycle");

  // The FIFO head holds while the angle unit waits. Checked on sampled flops, because
  // ang_det_ready comes from another gated clock domain and a concurrent assertion in the
  // simulator can see it after that domain has updated.
  logic chk_wait;
  logic [45:0] chk_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wait <= 1'b0;
    end else begin
      if (chk_wait && !seq_clear) begin
        a_det_stable :
        assert (cfar_det_valid &&
                {cfar_det_margin, cfar_det_power, cfar_det_d, cfar_det_r} == chk_head)
        else $error("wf_rdr_cfar_chk: detection changed while waiting");
      end
      chk_wait <= cfar_det_valid && !ang_det_ready && !seq_clear;
      chk_head <= {cfar_det_margin, cfar_det_power, cfar_det_d, cfar_det_r};
    end
  end

  // FOUND counts every detection
  a_found :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear || seq_cfar_start)
      win_det_valid_s4 |=> cfar_found == $past(
      cfar_found
  ) + 16'd1)
  else $error("wf_rdr_cfar_chk: FOUND missed a detection");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      cfar_done |-> cfar_busy ##1 !cfar_done)
  else $error("wf_rdr_cfar_chk: cfar_done not a single pulse with busy");

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear) cfar_done |-> !win_det_valid_s4)
  else $error("wf_rdr_cfar_chk: detection after cfar_done");

endmodule

bind wf_rdr_cfar wf_rdr_cfar_chk u_wf_rdr_cfar_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_clear       (seq_clear),
    .seq_cfar_start  (seq_cfar_start),
    .det_push        (det_push),
    .det_level       (det_level),
    .cfg_maxdet      (cfg_maxdet),
    .win_det_valid_s4(win_det_valid_s4),
    .win_det_r_s4    (win_det_r_s4),
    .win_det_d_s4    (win_det_d_s4),
    .flag_word_full  (flag_word_full),
    .win_flag_rd     (win_flag_rd),
    .cfar_det_valid  (cfar_det_valid),
    .ang_det_ready   (ang_det_ready),
    .cfar_det_r      (cfar_det_r),
    .cfar_det_d      (cfar_det_d),
    .cfar_det_power  (cfar_det_power),
    .cfar_det_margin (cfar_det_margin),
    .cfar_found      (cfar_found),
    .cfar_done       (cfar_done),
    .cfar_busy       (cfar_busy)
);
