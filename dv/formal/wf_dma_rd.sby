[tasks]
bmc

[options]
# Bounded: every trace of up to 16 cycles from reset
bmc: mode bmc
bmc: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I . wf_fifo.v wf_sram_dp_model.v wf_sram_dp.v wf_sram_fifo.v wf_dma_rd_route.v wf_dma_stop.v wf_dma_rd.v wf_dma_stop_ref.sv wf_dma_rd_props.sv wf_dma_rd_formal.sv --top wf_dma_rd_formal
prep -top wf_dma_rd_formal
async2sync

[files]
../../rtl/wf_fifo.v
../../rtl/wf_sram_dp_model.v
../../rtl/wf_sram_dp.v
../../rtl/wf_sram_fifo.v
../../rtl/wf_dma_rd_route.v
../../rtl/wf_dma_stop.v
../../rtl/wf_dma_rd.v
../../rtl/include/wf_params.vh
../../rtl/include/wf_ctx.vh
wf_dma_stop_ref.sv
wf_dma_rd_props.sv
wf_dma_rd_formal.sv
