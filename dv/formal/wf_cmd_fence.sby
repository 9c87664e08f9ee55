[tasks]
bmc

[options]
# Bounded: every trace of up to 30 cycles from reset, stopped as a failure after 20 minutes
bmc: mode bmc
bmc: depth 30
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -I . wf_cmd_seq.v wf_cmd_fence_props.sv wf_cmd_fence_formal.sv --top wf_cmd_fence_formal
prep -top wf_cmd_fence_formal
async2sync

[files]
../../rtl/wf_cmd_seq.v
../../rtl/include/wf_params.vh
../../rtl/include/wf_desc.vh
../../rtl/include/wf_ctx.vh
wf_cmd_fence_props.sv
wf_cmd_fence_formal.sv
