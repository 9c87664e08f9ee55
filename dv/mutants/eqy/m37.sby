# Mutant 37 sequential equivalence

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# Read both trees under their own names
read_slang -I gold/include gold/wf_fifo.v gold/wf_cmd_stat.v --top wf_cmd_stat
prep -flatten -top wf_cmd_stat
rename wf_cmd_stat gold
design -stash gold
read_slang -I gate/include gate/wf_fifo.v gate/wf_cmd_stat.v --top wf_cmd_stat
prep -flatten -top wf_cmd_stat
rename wf_cmd_stat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Compare the outputs and every register but the mutated one
memory -nomap
memory_map
opt_clean
expose -dff -shared gold/w:* gate/w:* %u gold/w:tenc_step_s1 gate/w:tenc_step_s1 %u %d

# Start both copies from the same power-up state, with reset free
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
gold
gate
