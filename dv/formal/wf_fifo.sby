[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang wf_fifo.v wf_fifo_props.sv wf_fifo_formal.sv --top wf_fifo_formal
prep -top wf_fifo_formal
async2sync

[files]
../../rtl/wf_fifo.v
wf_fifo_props.sv
wf_fifo_formal.sv
