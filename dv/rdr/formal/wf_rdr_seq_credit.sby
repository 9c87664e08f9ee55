[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang wf_rdr_seq_credit.v wf_rdr_seq_credit_props.sv wf_rdr_seq_credit_formal.sv --top wf_rdr_seq_credit_formal
prep -top wf_rdr_seq_credit_formal
async2sync

[files]
../../../rtl/rdr/wf_rdr_seq_credit.v
wf_rdr_seq_credit_props.sv
wf_rdr_seq_credit_formal.sv
