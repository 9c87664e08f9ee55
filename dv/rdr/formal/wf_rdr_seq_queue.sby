[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang -I . wf_rdr_seq_check.v wf_rdr_seq_queue.v wf_rdr_seq_queue_props.sv wf_rdr_seq_queue_formal.sv --top wf_rdr_seq_queue_formal
prep -top wf_rdr_seq_queue_formal
async2sync

[files]
../../../rtl/rdr/wf_rdr_seq_check.v
../../../rtl/rdr/wf_rdr_seq_queue.v
../../../rtl/rdr/include/wf_rdr_params.vh
../../../rtl/rdr/include/wf_rdr_desc.vh
wf_rdr_seq_queue_props.sv
wf_rdr_seq_queue_formal.sv
