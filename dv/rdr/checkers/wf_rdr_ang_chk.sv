// Angle unit checker

module wf_rdr_ang_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic        seq_cfar_start,
    input logic        ang_active,
    input logic [31:0] cfg_det_addr,
    input logic [ 4:0] ring_used,
    input logic        ang_cube_rd_valid,
    input logic        cube_ang_valid,
    input logic        ang_win_valid,
    input logic        ang_win_pad,
    input logic [15:0] ang_win_tag,
    input logic        fft_out_valid,
    input logic [15:0] fft_out_tag,
    input logic        fft_out_last,
    input logic        ang_wr_valid,
    input logic        dma_ang_wr_ready,
    input logic [31:0] ang_wr_addr,
    input logic [63:0] ang_wdata,
    input logic [ 8:0] ang_written,
    input logic        ang_done,
    input logic        ang_busy
);

  localparam int RING_DEPTH = 16;

  logic [8:0] chk_fed;
  logic [8:0] chk_finished;

  // Count transforms fed and finished in the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fed      <= 9'd0;
      chk_finished <= 9'd0;
    end else if (seq_clear || seq_cfar_start) begin
      chk_fed      <= 9'd0;
      chk_finished <= 9'd0;
    end else begin
      if (ang_win_valid && ang_win_tag[8:0] != chk_fed) chk_fed <= ang_win_tag[8:0];
      if (ang_active && fft_out_valid && fft_out_last) chk_finished <= chk_finished + 1'b1;
    end
  end

  // Detections are fed in order, each with its own index
  a_feed_order :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear || seq_cfar_start)
      ang_win_valid |-> ang_win_tag[8:0] == chk_fed || ang_win_tag[8:0] == chk_fed + 9'd1)
  else $error("wf_rdr_ang_chk: angle sample with tag %0d after %0d", ang_win_tag, chk_fed);

  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= RING_DEPTH)
  else $error("wf_rdr_ang_chk: detection ring overflow");

  // Angle outputs come in detection order, and the cube answers two cycles after a read.
  // Checked on sampled flops, since both come from other gated clock domains.
  logic [1:0] chk_cube_reads;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cube_reads <= 2'b00;
    end else begin
      if (!seq_clear && ang_active && fft_out_valid) begin
        a_fft_order :
        assert (fft_out_tag == {7'd0, chk_finished})
        else
          $error(
              "wf_rdr_ang_chk: angle FFT output of tag %0d, expected %0d", fft_out_tag, chk_finished
          );
      end
      if (!seq_clear && chk_cube_reads[1]) begin
        a_cube_latency :
        assert (cube_ang_valid)
        else $error("wf_rdr_ang_chk: cube did not answer an angle read two cycles later");
      end
      chk_cube_reads <= seq_clear ? 2'b00 : {chk_cube_reads[0], ang_cube_rd_valid};
    end
  end

  // Records leave in order, one word each, and hold while stalled
  a_record_addr :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      ang_wr_valid |-> ang_wr_addr == cfg_det_addr + {20'd0, ang_written, 3'd0})
  else $error("wf_rdr_ang_chk: record at %h, expected record %0d", ang_wr_addr, ang_written);

  logic chk_record_wait;
  logic [95:0] chk_record;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_record_wait <= 1'b0;
    end else begin
      if (chk_record_wait && !seq_clear) begin
        a_record_stable :
        assert (ang_wr_valid && {ang_wr_addr, ang_wdata} == chk_record)
        else $error("wf_rdr_ang_chk: record changed while waiting");
      end
      chk_record_wait <= ang_wr_valid && !dma_ang_wr_ready && !seq_clear;
      chk_record      <= {ang_wr_addr, ang_wdata};
    end
  end

  a_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      ang_wr_valid |-> ang_wdata[31:24] == 8'd0)
  else $error("wf_rdr_ang_chk: record bits 31:24 not zero");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      ang_done |-> ang_busy ##1 !ang_done)
  else $error("wf_rdr_ang_chk: ang_done not a single pulse with busy");

  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      ang_done |-> ring_used == 5'd0 && !ang_wr_valid)
  else $error("wf_rdr_ang_chk: ang_done with records still held");

endmodule

bind wf_rdr_ang wf_rdr_ang_chk u_wf_rdr_ang_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_clear        (seq_clear),
    .seq_cfar_start   (seq_cfar_start),
    .ang_active       (ang_active),
    .cfg_det_addr     (cfg_det_addr),
    .ring_used        (ring_used),
    .ang_cube_rd_valid(ang_cube_rd_valid),
    .cube_ang_valid   (cube_ang_valid),
    .ang_win_valid    (ang_win_valid),
    .ang_win_pad      (ang_win_pad),
    .ang_win_tag      (ang_win_tag),
    .fft_out_valid    (fft_out_valid),
    .fft_out_tag      (fft_out_tag),
    .fft_out_last     (fft_out_last),
    .ang_wr_valid     (ang_wr_valid),
    .dma_ang_wr_ready (dma_ang_wr_ready),
    .ang_wr_addr      (ang_wr_addr),
    .ang_wdata        (ang_wdata),
    .ang_written      (ang_written),
    .ang_done         (ang_done),
    .ang_busy         (ang_busy)
);
