[tasks]
address
data
outstanding

[options]
# Bounded: every trace of up to 16 cycles from reset for the burst addresses and lengths and
# for the data and its order, and of up to 24 cycles for the outstanding limit, which takes
# 20 cycles to reach. Each is a task of its own on a smaller cone of logic.
mode bmc
address: depth 16
data: depth 16
outstanding: depth 24

[engines]
abc bmc3

[script]
address: read_slang -DFORMAL -DPROVE_ADDRESS -I . wf_fifo.v wf_sram_dp_model.v wf_sram_dp.v wf_sram_fifo.v wf_rdr_dma_wr.v wf_rdr_dma_wr_props.sv wf_rdr_dma_wr_formal.sv --top wf_rdr_dma_wr_formal
data: read_slang -DFORMAL -DPROVE_DATA -I . wf_fifo.v wf_sram_dp_model.v wf_sram_dp.v wf_sram_fifo.v wf_rdr_dma_wr.v wf_rdr_dma_wr_props.sv wf_rdr_dma_wr_formal.sv --top wf_rdr_dma_wr_formal
outstanding: read_slang -DFORMAL -DPROVE_OUTSTANDING -I . wf_fifo.v wf_sram_dp_model.v wf_sram_dp.v wf_sram_fifo.v wf_rdr_dma_wr.v wf_rdr_dma_wr_props.sv wf_rdr_dma_wr_formal.sv --top wf_rdr_dma_wr_formal
prep -top wf_rdr_dma_wr_formal
async2sync

[files]
../../../rtl/wf_fifo.v
../../../rtl/wf_sram_dp_model.v
../../../rtl/wf_sram_dp.v
../../../rtl/wf_sram_fifo.v
../../../rtl/rdr/wf_rdr_dma_wr.v
../../../rtl/rdr/include/wf_rdr_params.vh
../../../rtl/rdr/include/wf_rdr_desc.vh
wf_rdr_dma_wr_props.sv
wf_rdr_dma_wr_formal.sv
