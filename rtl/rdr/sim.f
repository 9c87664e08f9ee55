rtl/wf_clk_gate.v
rtl/wf_reset_sync.v
rtl/wf_fifo.v
rtl/wf_sram_sp.v
rtl/wf_sram_dp.v
rtl/wf_sram_model.v
rtl/wf_sram_dp_model.v
rtl/rdr/wf_rdr_regs.v
rtl/rdr/wf_rdr_seq.v
rtl/rdr/wf_rdr_dma.v
rtl/rdr/wf_rdr_win.v
rtl/rdr/wf_rdr_fft.v
rtl/rdr/wf_rdr_twiddle.v
rtl/rdr/wf_rdr_cube.v
rtl/rdr/wf_rdr_pow.v
rtl/rdr/wf_rdr_log2.v
rtl/rdr/wf_rdr_cfar.v
rtl/rdr/wf_rdr_ang.v
rtl/rdr/wf_rdr_top.v
rtl/rdr/wf_rdr_seq_queue.v
rtl/rdr/wf_rdr_seq_check.v
rtl/rdr/wf_rdr_seq_credit.v
rtl/rdr/wf_rdr_seq_pass.v
rtl/wf_sram_fifo.v
rtl/rdr/wf_rdr_pow_log2.v
rtl/rdr/wf_rdr_pow_rows.v
rtl/rdr/wf_rdr_cfar_win.v
rtl/rdr/wf_rdr_dma_rd.v
rtl/rdr/wf_rdr_dma_wr.v
rtl/rdr/wf_rdr_fft_delay.v
rtl/rdr/wf_rdr_fft_stage.v
rtl/rdr/wf_rdr_fft_multiplier.v
