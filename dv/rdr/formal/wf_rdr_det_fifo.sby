[tasks]
bmc

[options]
# Bounded: every trace of up to 24 cycles from reset, on the detection FIFO at 8 entries
# with MAXDET at most 8, which fills and wraps it
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I . wf_sram_dp_model.v wf_sram_dp.v wf_sram_fifo.v wf_rdr_det_fifo_props.sv wf_rdr_det_fifo_formal.sv --top wf_rdr_det_fifo_formal
prep -top wf_rdr_det_fifo_formal
async2sync

[files]
../../../rtl/wf_sram_dp_model.v
../../../rtl/wf_sram_dp.v
../../../rtl/wf_sram_fifo.v
wf_rdr_det_fifo_props.sv
wf_rdr_det_fifo_formal.sv
