// Slot token checker

module wf_cmd_tok_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clr,
    input logic [ 3:0] dma_act_fill,
    input logic [ 3:0] post_act_fill,
    input logic [ 3:0] opf_act_release,
    input logic [ 3:0] dma_act_release,
    input logic [ 1:0] dma_wgt_fill,
    input logic [ 1:0] opf_wgt_release,
    input logic [11:0] tok_act_use,
    input logic [ 3:0] tok_act_full,
    input logic [ 1:0] tok_wgt_full
);

  localparam int SLOTS = 4;
  localparam int TICKET_W = 3;

  wire [SLOTS-1:0] chk_fill = dma_act_fill | post_act_fill;
  wire [SLOTS-1:0] chk_release = opf_act_release | dma_act_release;

  // One producer and one consumer per slot at a time
  a_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n || clr) (dma_act_fill & post_act_fill) == '0)
  else $error("two producers filled one activation slot");

  a_release_one :
  assert property (@(posedge clk) disable iff (!rst_n || clr) (opf_act_release & dma_act_release) == '0)
  else $error("two consumers released one activation slot");

  a_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n || clr) (chk_fill & tok_act_full) == '0)
  else $error("activation slot filled while full");

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || clr) (chk_release & ~tok_act_full) == '0)
  else $error("activation slot released while empty");

  // Keep last cycle's tokens and pulses
  logic [SLOTS*TICKET_W-1:0] chk_use_q;
  logic [         SLOTS-1:0] chk_full_q;
  logic [         SLOTS-1:0] chk_fill_q;
  logic [         SLOTS-1:0] chk_release_q;
  logic                      chk_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q <= 1'b0;
    end else begin
      chk_use_q     <= tok_act_use;
      chk_full_q    <= tok_act_full;
      chk_fill_q    <= chk_fill;
      chk_release_q <= chk_release;
      chk_open_q    <= !clr;
    end
  end

  // Uses advance one ticket per release, and the flag follows fill and release.
  // The previous values are kept in registers because $past of a signal inside a generate loop
  // returned another slot's value in Verilator 5.052.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_use_step :
    assert property (@(posedge clk) disable iff (!rst_n || clr)
        chk_open_q |-> tok_act_use[slot*TICKET_W+:TICKET_W]
        == chk_use_q[slot*TICKET_W+:TICKET_W] + chk_release_q[slot])
    else $error("slot %0d use did not step exactly on its releases", slot);

    a_full_step :
    assert property (@(posedge clk) disable iff (!rst_n || clr)
        chk_open_q |-> tok_act_full[slot] == (chk_fill_q[slot] || (chk_full_q[slot] && !chk_release_q[slot])))
    else $error("slot %0d flag does not follow fill and release", slot);
  end

  // Weight ring
  a_wgt_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n || clr) (dma_wgt_fill & tok_wgt_full) == '0)
  else $error("weight slot filled while full");

  a_wgt_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || clr) (opf_wgt_release & ~tok_wgt_full) == '0)
  else $error("weight slot released while empty");

  // Clear empties every slot
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr |=> tok_act_full == '0 && tok_act_use == '0 && tok_wgt_full == '0)
  else $error("slot tokens not cleared");

endmodule

bind wf_cmd_tok wf_cmd_tok_chk u_wf_cmd_tok_chk (.*);
