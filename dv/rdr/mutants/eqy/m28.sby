# Mutant 28 sequential equivalence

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
expose -dff -shared gold/w:* gate/w:* %u gold/w:wr_data_s2 gate/w:wr_data_s2 %u %d

# Start both copies from the same power-up state, with reset free
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter

# Add the write data invariant, with every other miter input free
expose miter/w:gold.wr_data_s2 miter/w:gate.wr_data_s2 miter/w:gold.wr_valid_s2
read_verilog -formal wf_m28_check.sv
hierarchy -top wf_m28_check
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

[file wf_m28_check.sv]
// Write data invariant of mutant 28

module wf_m28_check (
    clk
);

  input wire clk;

  wire [31:0] gold_data;
  wire [31:0] gate_data;
  wire valid;

  miter u_miter (
      .in_clk             (clk),
      .\gold.wr_data_s2  (gold_data),
      .\gate.wr_data_s2  (gate_data),
      .\gold.wr_valid_s2 (valid)
  );

  // Allow the write data to differ only while no bank write is presented
  always @* assert (!valid || (gold_data == gate_data));

endmodule
