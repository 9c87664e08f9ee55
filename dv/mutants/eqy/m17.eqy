[gold]
read_slang -I gold/include gold/wf_opf_act.v --top wf_opf_act
prep -flatten -top wf_opf_act

[gate]
read_slang -I gate/include gate/wf_opf_act.v --top wf_opf_act
prep -flatten -top wf_opf_act

[strategy sat]
use sat
depth 5
