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
