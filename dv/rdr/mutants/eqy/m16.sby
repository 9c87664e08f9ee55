# Mutant 16 sequential equivalence

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# Read both trees under their own names, with the burst buffer macro as a black box
read_slang -I gold/rdr/include wf_sram_dp_box.v gold/wf_fifo.v gold/wf_sram_fifo.v gold/rdr/wf_rdr_dma_wr.v --top wf_rdr_dma_wr
prep -flatten -top wf_rdr_dma_wr
rename wf_rdr_dma_wr gold
design -stash gold
read_slang -I gate/rdr/include wf_sram_dp_box.v gate/wf_fifo.v gate/wf_sram_fifo.v gate/rdr/wf_rdr_dma_wr.v --top wf_rdr_dma_wr
prep -flatten -top wf_rdr_dma_wr
rename wf_rdr_dma_wr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Cut the macro out. Its read data is one input shared by both copies, and every macro
# input is compared, so equal macro inputs stand for equal macro contents.
expose -input -shared gold/w:u_buf.ram_dout gate/w:u_buf.ram_dout
expose -shared gold/w:u_buf.ram_write gold/w:u_buf.ram_wr_ptr gold/w:u_buf.wr_data gold/w:u_buf.ram_read gold/w:u_buf.ram_rd_ptr %u %u %u %u gate/w:u_buf.ram_write gate/w:u_buf.ram_wr_ptr gate/w:u_buf.wr_data gate/w:u_buf.ram_read gate/w:u_buf.ram_rd_ptr %u %u %u %u %u
delete t:wf_sram_dp

# Compare the outputs and every register but the mutated one
memory -nomap
memory_map
opt_clean
expose -dff -shared gold/w:* gate/w:* %u gold/w:next_addr gate/w:next_addr %u %d

# Start both copies from the same power-up state, with reset free
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter

# Add the command address invariant, with every other miter input free
expose miter/w:gold.next_addr miter/w:gate.next_addr miter/w:gold.next_valid
read_verilog -formal wf_m16_check.sv
hierarchy -top wf_m16_check
proc
flatten
setundef -undriven -anyseq
check -assert

[files]
gold
gate

[file wf_sram_dp_box.v]
(* blackbox *)
module wf_sram_dp (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 64;
  parameter integer ADDR_W = 6;
  parameter integer WIDTH = 64;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

endmodule

[file wf_m16_check.sv]
// Command address invariant of mutant 16

module wf_m16_check (
    clk
);

  input wire clk;

  wire [31:0] gold_addr;
  wire [31:0] gate_addr;
  wire valid;

  miter u_miter (
      .in_clk            (clk),
      .\gold.next_addr   (gold_addr),
      .\gate.next_addr   (gate_addr),
      .\gold.next_valid  (valid)
  );

  // Allow the held addresses to differ only while the slot is empty
  always @* assert (!valid || (gold_addr == gate_addr));

endmodule
