// Power and map unit checker

module wf_rdr_pow_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic        map_write_s7,
    input logic        cfar_map_rd_valid,
    input logic        lane_write,
    input logic [ 7:0] lane_row,
    input logic [ 8:0] rows_complete,
    input logic [ 8:0] rows_sent,
    input logic        pow_wr_valid,
    input logic        dma_pow_wr_ready,
    input logic [31:0] pow_wr_addr,
    input logic        pow_wdata_valid,
    input logic        dma_pow_wdata_ready,
    input logic [63:0] pow_wdata,
    input logic        pow_row_free,
    input logic        pow_doppler_done,
    input logic        pow_busy
);

  // Map memory takes one access per cycle
  a_map_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_write_s7 && cfar_map_rd_valid))
  else $error("wf_rdr_pow_chk: map write and CFAR read in the same cycle");

  // A row buffer half is written only once the row two places earlier has been handed over
  a_half_free :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      lane_write |-> ({1'b0, lane_row} < rows_sent + 9'd2) && ({1'b0, lane_row} >= rows_complete))
  else
    $error(
        "wf_rdr_pow_chk: row %0d written with %0d rows sent, %0d complete",
        lane_row,
        rows_sent,
        rows_complete
    );

  // Handshakes hold while stalled. Checked on sampled flops, since the readies come from
  // the DMA's gated clock domain.
  logic chk_cmd_wait;
  logic chk_data_wait;
  logic [31:0] chk_cmd_addr;
  logic [63:0] chk_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cmd_wait  <= 1'b0;
      chk_data_wait <= 1'b0;
    end else begin
      if (chk_cmd_wait && !seq_clear) begin
        a_cmd_stable :
        assert (pow_wr_valid && pow_wr_addr == chk_cmd_addr)
        else $error("wf_rdr_pow_chk: map row command changed while waiting");
      end
      if (chk_data_wait && !seq_clear) begin
        a_data_stable :
        assert (pow_wdata_valid && pow_wdata == chk_data)
        else $error("wf_rdr_pow_chk: map row beat changed while waiting");
      end
      chk_cmd_wait  <= pow_wr_valid && !dma_pow_wr_ready && !seq_clear;
      chk_data_wait <= pow_wdata_valid && !dma_pow_wdata_ready && !seq_clear;
      chk_cmd_addr  <= pow_wr_addr;
      chk_data      <= pow_wdata;
    end
  end

  // Done and credits are single pulses seen with busy high
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      pow_doppler_done |-> pow_busy ##1 !pow_doppler_done)
  else $error("wf_rdr_pow_chk: pow_doppler_done not a single pulse with busy");

  a_free_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear) pow_row_free |=> !pow_row_free)
  else $error("wf_rdr_pow_chk: pow_row_free held");

endmodule

bind wf_rdr_pow wf_rdr_pow_chk u_wf_rdr_pow_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_clear          (seq_clear),
    .map_write_s7       (map_write_s7),
    .cfar_map_rd_valid  (cfar_map_rd_valid),
    .lane_write         (pow_lane_write_s8),
    .lane_row           (pow_row_s[8]),
    .rows_complete      (u_rows.rows_complete),
    .rows_sent          (u_rows.rows_sent),
    .pow_wr_valid       (pow_wr_valid),
    .dma_pow_wr_ready   (dma_pow_wr_ready),
    .pow_wr_addr        (pow_wr_addr),
    .pow_wdata_valid    (pow_wdata_valid),
    .dma_pow_wdata_ready(dma_pow_wdata_ready),
    .pow_wdata          (pow_wdata),
    .pow_row_free       (pow_row_free),
    .pow_doppler_done   (pow_doppler_done),
    .pow_busy           (pow_busy)
);
