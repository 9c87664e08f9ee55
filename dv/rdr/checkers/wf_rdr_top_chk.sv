// Radar top-level checker: clock gates and unit handshakes

module wf_rdr_top_chk (
    input logic clk,
    input logic sys_rst_n,
    input logic seq_clear,
    input logic seq_dma_flush,
    input logic dma_gate_en,
    input logic win_gate_en,
    input logic fft_gate_en,
    input logic cube_gate_en,
    input logic pow_gate_en,
    input logic cfar_gate_en,
    input logic ang_gate_en,

    input logic        seq_rd_valid,
    input logic        dma_rd_data_valid,
    input logic [63:0] dma_rd_data,
    input logic [ 1:0] dma_rd_data_dest,
    input logic        dma_rd_data_last,
    input logic        seq_rd_data_ready,
    input logic        win_rd_data_ready,
    input logic        win_load_done,
    input logic        pow_wr_valid,
    input logic        dma_pow_wr_ready,
    input logic [31:0] pow_wr_addr,
    input logic [ 7:0] pow_wr_beats,
    input logic        pow_wdata_valid,
    input logic        dma_pow_wdata_ready,
    input logic [63:0] pow_wdata,
    input logic        ang_wr_valid,
    input logic        dma_ang_wr_ready,
    input logic [31:0] ang_wr_addr,
    input logic [63:0] ang_wdata,
    input logic        seq_wr_valid,
    input logic        seq_wdata_valid,

    input logic        win_fft_valid,
    input logic [ 1:0] win_sat_count,
    input logic        fft_out_valid,
    input logic [ 4:0] fft_sat_count,
    input logic        cube_range_done,
    input logic        cube_doppler_done,
    input logic        cube_dop_valid,
    input logic        cube_ang_valid,
    input logic        pow_row_free,
    input logic        pow_doppler_done,
    input logic        ang_cube_rd_valid,
    input logic        ang_win_valid,
    input logic        cfar_map_rd_valid,
    input logic        cfar_det_valid,
    input logic        ang_det_ready,
    input logic [ 7:0] cfar_det_r,
    input logic [ 5:0] cfar_det_d,
    input logic [15:0] cfar_det_power,
    input logic [15:0] cfar_det_margin,
    input logic        cfar_done,
    input logic        ang_done
);

  localparam logic [1:0] DEST_DESC = 2'd0;

  // Every signal checked here comes from a gated unit, so the checks sample
  // it in a procedural block on the ungated clock, exactly as the sequencer's
  // own flops do, rather than in concurrent assertions.
  wire rd_beat_ready = (dma_rd_data_dest == DEST_DESC) ? seq_rd_data_ready : win_rd_data_ready;

  logic rd_wait;
  logic [63:0] rd_data_q;
  logic [1:0] rd_dest_q;
  logic rd_last_q;
  logic pow_cmd_wait;
  logic [31:0] pow_addr_q;
  logic [7:0] pow_beats_q;
  logic pow_data_wait;
  logic [63:0] pow_wdata_q;
  logic ang_wait;
  logic [31:0] ang_addr_q;
  logic [63:0] ang_wdata_q;
  logic det_wait;
  logic [45:0] det_q;

  // Remember stalled handshakes
  // A flush or clear may drop a stalled transfer, so it ends the wait.
  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      rd_wait       <= 1'b0;
      pow_cmd_wait  <= 1'b0;
      pow_data_wait <= 1'b0;
      ang_wait      <= 1'b0;
      det_wait      <= 1'b0;
    end else begin
      rd_wait       <= dma_rd_data_valid && !rd_beat_ready && !seq_clear && !seq_dma_flush;
      pow_cmd_wait  <= pow_wr_valid && !dma_pow_wr_ready && !seq_clear && !seq_dma_flush;
      pow_data_wait <= pow_wdata_valid && !dma_pow_wdata_ready && !seq_clear && !seq_dma_flush;
      ang_wait      <= ang_wr_valid && !dma_ang_wr_ready && !seq_clear && !seq_dma_flush;
      det_wait      <= cfar_det_valid && !ang_det_ready && !seq_clear;
    end
  end

  always @(posedge clk) begin
    rd_data_q   <= dma_rd_data;
    rd_dest_q   <= dma_rd_data_dest;
    rd_last_q   <= dma_rd_data_last;
    pow_addr_q  <= pow_wr_addr;
    pow_beats_q <= pow_wr_beats;
    pow_wdata_q <= pow_wdata;
    ang_addr_q  <= ang_wr_addr;
    ang_wdata_q <= ang_wdata;
    det_q       <= {cfar_det_r, cfar_det_d, cfar_det_power, cfar_det_margin};
  end

  // Check gates and handshakes
  always @(posedge clk) begin
    if (sys_rst_n) begin

      // A unit whose gate is closed presents nothing, because its outputs
      // freeze with its clock and would repeat or stall.
      a_dma_gate_quiet :
      assert (dma_gate_en || !dma_rd_data_valid)
      else $error("wf_rdr_top_chk: DMA delivers a beat with its gate closed");
      a_win_gate_quiet :
      assert (win_gate_en || (!win_fft_valid && win_sat_count == 2'd0 && !win_load_done))
      else $error("wf_rdr_top_chk: window unit output with its gate closed");
      a_fft_gate_quiet :
      assert (fft_gate_en || (!fft_out_valid && fft_sat_count == 5'd0))
      else $error("wf_rdr_top_chk: FFT output with its gate closed");
      a_cube_gate_quiet :
      assert (cube_gate_en ||
              (!cube_range_done && !cube_doppler_done && !cube_dop_valid && !cube_ang_valid))
      else $error("wf_rdr_top_chk: cube output with its gate closed");
      a_pow_gate_quiet :
      assert (pow_gate_en ||
              (!pow_wr_valid && !pow_wdata_valid && !pow_doppler_done && !pow_row_free))
      else $error("wf_rdr_top_chk: power unit output with its gate closed");
      a_cfar_gate_quiet :
      assert (cfar_gate_en || (!cfar_map_rd_valid && !cfar_det_valid && !cfar_done))
      else $error("wf_rdr_top_chk: CFAR output with its gate closed");
      a_ang_gate_quiet :
      assert (ang_gate_en || (!ang_wr_valid && !ang_done && !ang_win_valid && !ang_cube_rd_valid))
      else $error("wf_rdr_top_chk: angle unit output with its gate closed");

      // Work reaches a unit only through an open gate
      a_dma_gate_work :
      assert (dma_gate_en || !(seq_rd_valid || seq_wr_valid || seq_wdata_valid || pow_wr_valid ||
                               pow_wdata_valid || ang_wr_valid))
      else $error("wf_rdr_top_chk: DMA command presented with its gate closed");
      a_win_gate_work :
      assert (win_gate_en ||
              !((dma_rd_data_valid && dma_rd_data_dest != DEST_DESC) || cube_dop_valid ||
                ang_win_valid))
      else $error("wf_rdr_top_chk: window unit input with its gate closed");
      a_fft_gate_work :
      assert (fft_gate_en || !win_fft_valid)
      else $error("wf_rdr_top_chk: FFT input with its gate closed");
      a_cube_gate_work :
      assert (cube_gate_en || !(ang_cube_rd_valid || pow_row_free))
      else $error("wf_rdr_top_chk: cube input with its gate closed");
      a_pow_gate_work :
      assert (pow_gate_en || !(cfar_map_rd_valid || cube_doppler_done))
      else $error("wf_rdr_top_chk: power unit input with its gate closed");
      a_ang_gate_work :
      assert (ang_gate_en || !(cfar_det_valid || cfar_done || cube_ang_valid))
      else $error("wf_rdr_top_chk: angle unit input with its gate closed");

      // Handshakes between units hold while stalled
      a_rd_beat_hold :
      assert (!rd_wait || seq_clear || seq_dma_flush ||
              (dma_rd_data_valid && dma_rd_data == rd_data_q && dma_rd_data_dest == rd_dest_q &&
               dma_rd_data_last == rd_last_q))
      else $error("wf_rdr_top_chk: read beat changed while waiting");
      a_pow_cmd_hold :
      assert (!pow_cmd_wait || seq_clear || seq_dma_flush ||
              (pow_wr_valid && pow_wr_addr == pow_addr_q && pow_wr_beats == pow_beats_q))
      else $error("wf_rdr_top_chk: map row command changed while waiting");
      a_pow_data_hold :
      assert (!pow_data_wait || seq_clear || seq_dma_flush ||
              (pow_wdata_valid && pow_wdata == pow_wdata_q))
      else $error("wf_rdr_top_chk: map row beat changed while waiting");
      a_ang_cmd_hold :
      assert (!ang_wait || seq_clear || seq_dma_flush ||
              (ang_wr_valid && ang_wr_addr == ang_addr_q && ang_wdata == ang_wdata_q))
      else $error("wf_rdr_top_chk: detection record changed while waiting");
      a_det_hold :
      assert (!det_wait || seq_clear ||
              (cfar_det_valid &&
               {cfar_det_r, cfar_det_d, cfar_det_power, cfar_det_margin} == det_q))
      else $error("wf_rdr_top_chk: detection changed while waiting");
    end
  end

endmodule

bind wf_rdr_top wf_rdr_top_chk u_wf_rdr_top_chk (.*);
