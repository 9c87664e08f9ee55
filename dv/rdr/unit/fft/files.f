rtl/wf_fifo.v
rtl/rdr/wf_rdr_twiddle.v
rtl/rdr/wf_rdr_fft_delay.v
rtl/rdr/wf_rdr_fft_stage.v
rtl/rdr/wf_rdr_fft_multiplier.v
rtl/rdr/wf_rdr_fft.v
dv/rdr/checkers/wf_rdr_fft_chk.sv
