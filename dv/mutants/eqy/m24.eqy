[gold]
read_slang -I gold/include gold/wf_cmd_seq.v --top wf_cmd_seq
prep -flatten -top wf_cmd_seq

[gate]
read_slang -I gate/include gate/wf_cmd_seq.v --top wf_cmd_seq
prep -flatten -top wf_cmd_seq

[strategy sat]
use sat
depth 5
