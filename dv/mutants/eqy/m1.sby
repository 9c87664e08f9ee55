# Mutant 1 sequential equivalence on the defined completion error

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# Read both trees under their own names, with the write buffer macro as a black box
read_slang -I gold/include -y gold --blackboxed-module wf_sram_dp gold/wf_dma_wr.v --top wf_dma_wr
prep -flatten -top wf_dma_wr
rename wf_dma_wr gold
design -stash gold
read_slang -I gate/include -y gate --blackboxed-module wf_sram_dp gate/wf_dma_wr.v --top wf_dma_wr
prep -flatten -top wf_dma_wr
rename wf_dma_wr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Cut the macro out. Its read data is one input shared by both copies, and every macro
# input is compared, so equal macro inputs stand for equal macro contents.
expose -input -shared gold/w:u_wbuf.ram_dout gate/w:u_wbuf.ram_dout
expose -shared gold/w:u_wbuf.ram_write gold/w:u_wbuf.ram_wr_ptr gold/w:u_wbuf.wr_data gold/w:u_wbuf.ram_read gold/w:u_wbuf.ram_rd_ptr %u %u %u %u gate/w:u_wbuf.ram_write gate/w:u_wbuf.ram_wr_ptr gate/w:u_wbuf.wr_data gate/w:u_wbuf.ram_read gate/w:u_wbuf.ram_rd_ptr %u %u %u %u %u
delete t:wf_sram_dp

# Take dma_wr_done_err out of the output comparison, because it is defined only while
# dma_wr_done is high. The check below compares it then. Keep its flop, which nothing
# else reads once the port is gone.
delete -port gold/w:dma_wr_done_err gate/w:dma_wr_done_err
setattr -set keep 1 gold/w:dma_wr_done_err gate/w:dma_wr_done_err

# Compare the other outputs and every register but the mutated one
memory -nomap
memory_map
opt_clean
expose -dff -shared gold/w:* gate/w:* %u gold/w:dma_wr_done_err gate/w:dma_wr_done_err %u %d

# Start both copies from the same power-up state, with reset free
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter

# Add the completion error check, with every other miter input free
expose miter/w:gold.dma_wr_done_err miter/w:gate.dma_wr_done_err miter/w:gold.dma_wr_done
read_verilog -formal wf_m1_check.sv
hierarchy -top wf_m1_check
proc
flatten
setundef -undriven -anyseq
check -assert

[files]
gold
gate

[file wf_m1_check.sv]
// Completion error check of mutant 1

module wf_m1_check (
    clk
);

  input wire clk;

  wire gold_err;
  wire gate_err;
  wire done;

  miter u_miter (
      .in_clk              (clk),
      .\gold.dma_wr_done_err (gold_err),
      .\gate.dma_wr_done_err (gate_err),
      .\gold.dma_wr_done     (done)
  );

  // Match the error flags whenever a completion is reported
  always @* assert (!done || (gold_err == gate_err));

endmodule
