[tasks]
safety
progress

[options]
safety: mode prove
safety: depth 10
# Progress is bounded to 24 cycles from reset
progress: mode bmc
progress: depth 24

[engines]
safety: smtbmc yices
progress: abc bmc3

[script]
safety: read_slang wf_cmd_tok.v wf_cmd_tok_props.sv wf_cmd_tok_formal.sv --top wf_cmd_tok_formal
progress: read_slang -D TOK_PROGRESS wf_cmd_tok.v wf_cmd_tok_props.sv wf_cmd_tok_formal.sv --top wf_cmd_tok_formal
prep -top wf_cmd_tok_formal
async2sync
# Make the undefined constants free inputs because the AIGER writer rejects them
progress: flatten
progress: opt -full
progress: techmap
progress: opt -fast
progress: setundef -anyseq

[files]
../../rtl/wf_cmd_tok.v
../../rtl/include/wf_params.vh
wf_cmd_tok_props.sv
wf_cmd_tok_formal.sv
