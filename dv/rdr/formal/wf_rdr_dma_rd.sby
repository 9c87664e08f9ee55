[tasks]
address
data

[options]
# Bounded: every trace of up to 14 cycles from reset for the burst addresses and lengths, and
# of up to 16 cycles for the outstanding bursts, the buffer and the delivered beats. The two
# are separate tasks, each on its own smaller cone of logic, and the buffer SRAM keeps only
# the low byte of each beat, which carries the beat number.
mode bmc
address: depth 14
data: depth 16

[engines]
abc bmc3

[script]
address: read_slang -DFORMAL -DPROVE_ADDRESS -I . wf_fifo.v wf_sram_dp_model_low.v wf_sram_dp.v wf_sram_fifo.v wf_rdr_dma_rd.v wf_rdr_dma_rd_props.sv wf_rdr_dma_rd_formal.sv --top wf_rdr_dma_rd_formal
data: read_slang -DFORMAL -DPROVE_DATA -I . wf_fifo.v wf_sram_dp_model_low.v wf_sram_dp.v wf_sram_fifo.v wf_rdr_dma_rd.v wf_rdr_dma_rd_props.sv wf_rdr_dma_rd_formal.sv --top wf_rdr_dma_rd_formal
prep -top wf_rdr_dma_rd_formal
async2sync

[files]
../../../rtl/wf_fifo.v
wf_sram_dp_model_low.v
../../../rtl/wf_sram_dp.v
../../../rtl/wf_sram_fifo.v
../../../rtl/rdr/wf_rdr_dma_rd.v
../../../rtl/rdr/include/wf_rdr_params.vh
wf_rdr_dma_rd_props.sv
wf_rdr_dma_rd_formal.sv
