// Window unit checker

module wf_rdr_win_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_clear,
    input logic       seq_win_load,
    input logic       dma_rd_data_valid,
    input logic [1:0] dma_rd_data_dest,
    input logic       win_rd_data_ready,
    input logic       win_load_done,
    input logic       cube_dop_valid,
    input logic       ang_win_valid,
    input logic [1:0] ang_win_chan,
    input logic [2:0] desc_chans,
    input logic       load_active,
    input logic       beat_valid,
    input logic       win_fft_valid,
    input logic       win_busy
);

  localparam logic [1:0] DEST_WIN = 2'd1;
  localparam logic [1:0] DEST_ADC = 2'd2;

  wire adc_offered = dma_rd_data_valid && dma_rd_data_dest == DEST_ADC;

  // The beat buffer drains one sample per cycle, so ready returns within three cycles
  a_ready_returns :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      !win_rd_data_ready |-> ##[1:3] win_rd_data_ready);

  // Load done lasts one cycle
  a_load_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      win_load_done |=> !win_load_done);

  // Check the inputs of other clock domains where the unit samples them
  always @(posedge clk) begin
    if (rst_n && !seq_clear) begin
      a_table_in_load :
      assert (!(dma_rd_data_valid && dma_rd_data_dest == DEST_WIN) || load_active)
      else $error("%m: window table beat outside a load");
      a_adc_outside_load :
      assert (!adc_offered || !load_active)
      else $error("%m: ADC beat during a window table load");
      a_load_restart :
      assert (!seq_win_load || !load_active)
      else $error("%m: window load started while one runs");
      a_one_source :
      assert ($onehot0({beat_valid, cube_dop_valid, ang_win_valid}))
      else $error("%m: more than one source feeds the multiplier");
      a_angle_channel :
      assert (!ang_win_valid || {1'b0, ang_win_chan} < desc_chans)
      else $error("%m: angle sample of channel %0d with C = %0d", ang_win_chan, desc_chans);
    end
  end

  // Busy covers every output
  a_busy_output :
  assert property (@(posedge clk) disable iff (!rst_n) win_fft_valid || win_load_done |-> win_busy);

endmodule

bind wf_rdr_win wf_rdr_win_chk u_wf_rdr_win_chk (.*);
