dv/checkers/wf_apb_chk.sv
dv/checkers/wf_axi_chk.sv
dv/checkers/wf_cmd_chk.sv
dv/checkers/wf_dma_chk.sv
dv/checkers/wf_fifo_chk.sv
dv/checkers/wf_opf_chk.sv
dv/checkers/wf_pe_chk.sv
dv/checkers/wf_post_chk.sv
dv/checkers/wf_spad_chk.sv
dv/checkers/wf_tenc_chk.sv
dv/checkers/wf_cover.sv
dv/checkers/wf_cmd_tok_chk.sv
dv/checkers/wf_cmd_queue_chk.sv
dv/checkers/wf_tenc_ser_chk.sv
dv/checkers/wf_pwr_chk.sv
dv/checkers/wf_dma_rd_chk.sv
dv/checkers/wf_dma_wr_chk.sv
dv/checkers/wf_cmd_fence_chk.sv
dv/checkers/wf_cmd_window_chk.sv
dv/checkers/wf_dma_wr_seq_chk.sv
dv/checkers/wf_cmd_hold_chk.sv
