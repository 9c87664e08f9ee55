# Mutant 30 sequential equivalence

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# Read both trees under their own names, with the cube banks as black boxes
read_slang -I gold/rdr/include wf_sram_sp_box.v gold/rdr/wf_rdr_cube.v --top wf_rdr_cube
prep -flatten -top wf_rdr_cube
rename wf_rdr_cube gold
design -stash gold
read_slang -I gate/rdr/include wf_sram_sp_box.v gate/rdr/wf_rdr_cube.v --top wf_rdr_cube
prep -flatten -top wf_rdr_cube
rename wf_rdr_cube gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Cut the banks out. Their read data is one input shared by both copies, and every bank
# input is compared, so equal bank inputs stand for equal bank contents.
expose -input -shared gold/w:bank_dout gate/w:bank_dout
expose -shared gold/w:bank_men gold/w:bank_wen gold/w:g_bank*.addr gold/w:g_bank*.din %u %u %u gate/w:bank_men gate/w:bank_wen gate/w:g_bank*.addr gate/w:g_bank*.din %u %u %u %u
delete t:wf_sram_sp

# Compare the outputs and every register but the mutated one
expose -dff -shared gold/w:* gate/w:* %u gold/w:dop_base gate/w:dop_base %u %d

# Start both copies from the same power-up state, with reset free
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter

# Add the column base invariant, with every other miter input free
expose miter/w:gold.dop_base miter/w:gate.dop_base miter/w:gold.dop_active
read_verilog -formal wf_m30_check.sv
hierarchy -top wf_m30_check
proc
flatten
setundef -undriven -anyseq
check -assert

[files]
gold
gate

[file wf_sram_sp_box.v]
(* blackbox *)
module wf_sram_sp (
    clk,
    men,
    wen,
    ren,
    addr,
    din,
    dout
);

  parameter integer DEPTH = 512;
  parameter integer ADDR_W = 9;
  parameter integer WIDTH = 64;

  input wire clk;
  input wire men;
  input wire wen;
  input wire ren;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] din;
  output wire [WIDTH-1:0] dout;

endmodule

[file wf_m30_check.sv]
// Column base invariant of mutant 30

module wf_m30_check (
    clk
);

  input wire clk;

  wire [9:0] gold_base;
  wire [9:0] gate_base;
  wire active;

  miter u_miter (
      .in_clk           (clk),
      .\gold.dop_base   (gold_base),
      .\gate.dop_base   (gate_base),
      .\gold.dop_active (active)
  );

  // Allow the column bases to differ only while no Doppler read runs
  always @* assert (!active || (gold_base == gate_base));

endmodule
