dv/rdr/checkers/wf_rdr_fft_chk.sv
dv/rdr/checkers/wf_rdr_win_chk.sv
dv/rdr/checkers/wf_rdr_pow_chk.sv
dv/rdr/checkers/wf_rdr_cfar_chk.sv
dv/rdr/checkers/wf_rdr_ang_chk.sv
dv/rdr/checkers/wf_rdr_seq_chk.sv
dv/rdr/checkers/wf_rdr_top_chk.sv
dv/rdr/checkers/wf_rdr_dma_chk.sv
dv/rdr/checkers/wf_rdr_cube_chk.sv
dv/checkers/wf_axi_chk.sv
dv/rdr/checkers/wf_rdr_cover.sv
dv/rdr/checkers/wf_rdr_dma_rd_chk.sv
dv/rdr/checkers/wf_rdr_dma_wr_chk.sv
dv/rdr/checkers/wf_rdr_seq_queue_chk.sv
dv/rdr/checkers/wf_rdr_seq_credit_chk.sv
dv/rdr/checkers/wf_rdr_det_fifo_chk.sv
