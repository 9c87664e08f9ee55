# Mutant 36 sequential equivalence

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# Read both trees under their own names
read_slang -I gold/include gold/wf_dma_wr_seq.v --top wf_dma_wr_seq
prep -flatten -top wf_dma_wr_seq
rename wf_dma_wr_seq gold
design -stash gold
read_slang -I gate/include gate/wf_dma_wr_seq.v --top wf_dma_wr_seq
prep -flatten -top wf_dma_wr_seq
rename wf_dma_wr_seq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Compare the outputs and every register but the mutated one
memory -nomap
memory_map
opt_clean
expose -dff -shared gold/w:* gate/w:* %u gold/w:sq_row_base gate/w:sq_row_base %u %d

# Start both copies from the same power-up state, with reset free
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter

# Add the row base invariant, with every other miter input free
expose miter/w:gold.sq_row_base miter/w:gate.sq_row_base miter/w:gold.sq_state
read_verilog -formal wf_m36_check.sv
hierarchy -top wf_m36_check
proc
flatten
setundef -undriven -anyseq
check -assert

[files]
gold
gate

[file wf_m36_check.sv]
// Row base invariant of mutant 36

module wf_m36_check (
    clk
);

  input wire clk;

  wire [9:0] gold_base;
  wire [9:0] gate_base;
  wire [2:0] state;

  miter u_miter (
      .in_clk            (clk),
      .\gold.sq_row_base (gold_base),
      .\gate.sq_row_base (gate_base),
      .\gold.sq_state    (state)
  );

  // The two row bases may differ only while the sequencer is idle
  always @* assert ((state == 3'd0) || (gold_base == gate_base));

endmodule
