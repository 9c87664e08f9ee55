[tasks]
bmc

[options]
# Bounded to 20 cycles from reset, two steps at the largest sizes
bmc: mode bmc
bmc: depth 20

[engines]
abc bmc3

[script]
read_slang wf_tenc_ser.v wf_tenc_ser_props.sv wf_tenc_ser_formal.sv --top wf_tenc_ser_formal
prep -top wf_tenc_ser_formal
async2sync
# Make the undefined constants free inputs because the AIGER writer rejects them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/wf_tenc_ser.v
../../rtl/include/wf_params.vh
wf_tenc_ser_props.sv
wf_tenc_ser_formal.sv
