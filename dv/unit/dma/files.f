rtl/wf_fifo.v
rtl/wf_sram_dp_model.v
rtl/wf_sram_dp.v
rtl/wf_sram_fifo.v
rtl/wf_dma_rd_route.v
rtl/wf_dma_rd.v
rtl/wf_dma_stop.v
rtl/wf_dma_wr_seq.v
rtl/wf_dma_wr.v
rtl/wf_dma.v
dv/checkers/wf_axi_chk.sv
dv/checkers/wf_dma_chk.sv
dv/checkers/wf_dma_rd_chk.sv
dv/checkers/wf_dma_wr_chk.sv
dv/checkers/wf_fifo_chk.sv
dv/checkers/wf_dma_wr_seq_chk.sv
