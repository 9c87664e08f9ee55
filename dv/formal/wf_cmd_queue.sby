[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
smtbmc yices

[script]
read_slang wf_cmd_queue.v wf_cmd_queue_props.sv wf_cmd_queue_formal.sv --top wf_cmd_queue_formal
prep -top wf_cmd_queue_formal
async2sync

[files]
../../rtl/wf_cmd_queue.v
../../rtl/include/wf_params.vh
wf_cmd_queue_props.sv
wf_cmd_queue_formal.sv
