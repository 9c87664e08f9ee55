// Operand fetch checker

module wf_opf_chk #(
    parameter int CMD_BITS  = 1,
    parameter int PASS_BITS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_cmp_valid,
    input logic [CMD_BITS-1:0] cmd_cmp_cmd,
    input logic opf_cmp_ready,
    input logic cmd_clear,
    input logic [11:0] tok_act_use,
    input logic [3:0] tok_act_full,
    input logic [31:0] tok_act_rows,
    input logic [1:0] tok_wgt_full,
    input logic [7:0] opf_act_rd_en,
    input logic [79:0] opf_act_rd_addr,
    input logic [3:0] opf_wgt_rd_en,
    input logic [39:0] opf_wgt_rd_addr,
    input logic opf_set_valid,
    input logic tenc_set_ready,
    input logic [2047:0] opf_set_act,
    input logic [2047:0] opf_set_wgt,
    input logic opf_set_wgt_reuse,
    input logic [6:0] opf_set_lmin,
    input logic opf_set_acc,
    input logic opf_set_first,
    input logic opf_set_last,
    input logic [7:0] opf_set_row_mask,
    input logic [7:0] opf_set_col_mask,
    input logic [3:0] opf_set_tag,
    input logic opf_pass_valid,
    input logic [PASS_BITS-1:0] opf_pass,
    input logic post_pass_ready
);

  // Include files carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Keep eight commands, because the readers can trail the command queue by several short
  // commands.
  localparam int RECENT = 8;

  // Record the slots of recent commands
  logic [CCMD_IN_SLOT_W-1:0] chk_in_slot[RECENT];
  logic [CCMD_IN_TICKET_W-1:0] chk_in_ticket[RECENT];
  logic chk_wgt_slot[RECENT];
  logic chk_fc[RECENT];
  logic [LCTX_IN_RW_W-1:0] chk_in_rw[RECENT];
  logic [RECENT-1:0] chk_live;

  wire [CCMD_W-1:0] chk_cmd = cmd_cmp_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= '0;
    end else if (cmd_clear) begin
      chk_live <= '0;
    end else if (cmd_cmp_valid && opf_cmp_ready) begin
      for (int i = RECENT - 1; i > 0; i--) begin
        chk_in_slot[i] <= chk_in_slot[i-1];
        chk_in_ticket[i] <= chk_in_ticket[i-1];
        chk_wgt_slot[i] <= chk_wgt_slot[i-1];
        chk_fc[i] <= chk_fc[i-1];
        chk_in_rw[i] <= chk_in_rw[i-1];
      end
      chk_in_slot[0] <= chk_cmd[CCMD_IN_SLOT_LSB+:CCMD_IN_SLOT_W];
      chk_in_ticket[0] <= chk_cmd[CCMD_IN_TICKET_LSB+:CCMD_IN_TICKET_W];
      chk_wgt_slot[0] <= chk_cmd[CCMD_WGT_SLOT_LSB];
      chk_fc[0] <= chk_cmd[CCMD_CTX_LSB+LCTX_OP_LSB+:LCTX_OP_W] == OP_FC;
      // A fully connected or cascaded input is read only when the slot is full
      chk_in_rw[0] <= (chk_cmd[CCMD_CTX_LSB+LCTX_OP_LSB+:LCTX_OP_W] == OP_FC ||
                       chk_cmd[CCMD_CTX_LSB+LCTX_CAS_IN_LSB]) ? '0 :
          chk_cmd[CCMD_CTX_LSB+LCTX_IN_RW_LSB+:LCTX_IN_RW_W];
      chk_live <= {chk_live[RECENT-2:0], 1'b1};
    end
  end

  function automatic bit act_slot_known(logic [CCMD_IN_SLOT_W-1:0] slot);
    for (int i = 0; i < RECENT; i++) begin
      if (chk_live[i] && chk_in_slot[i] == slot &&
          chk_in_ticket[i] == tok_act_use[slot*SPAD_TICKET_W+:SPAD_TICKET_W]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A slot that is not yet full may be read only in rows that have landed
  function automatic bit act_row_landed(int slot, int addr);
    for (int i = 0; i < RECENT; i++) begin
      if (chk_live[i] && chk_in_slot[i] == slot[CCMD_IN_SLOT_W-1:0] &&
          chk_in_ticket[i] == tok_act_use[slot*SPAD_TICKET_W+:SPAD_TICKET_W]) begin
        return chk_in_rw[i] != 0 &&
            (addr - slot * SPAD_ACT_SLOT_WORDS) / int'(chk_in_rw[i]) <
            int'(tok_act_rows[slot*SPAD_ROWS_W+:SPAD_ROWS_W]);
      end
    end
    return 1'b0;
  endfunction

  function automatic bit wgt_slot_known(logic slot);
    for (int i = 0; i < RECENT; i++) begin
      if (chk_live[i] && (chk_fc[i] || chk_wgt_slot[i] == slot)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check every read against the slot tokens
  always_ff @(posedge clk) begin
    if (rst_n && !cmd_clear) begin
      for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
        if (opf_act_rd_en[b]) begin
          automatic int addr = int'(opf_act_rd_addr[b*SPAD_ACT_AW+:SPAD_ACT_AW]);
          automatic int slot = addr / SPAD_ACT_SLOT_WORDS;
          assert (slot < SPAD_ACT_SLOTS)
          else $error("opf_chk: activation read past the last slot, bank %0d addr %0d", b, addr);
          assert (tok_act_full[slot] || act_row_landed(slot, addr))
          else
            $error(
                "opf_chk: activation slot %0d read at %0d before its row landed (%0d rows)",
                slot,
                addr,
                tok_act_rows[slot*SPAD_ROWS_W+:SPAD_ROWS_W]
            );
          assert (act_slot_known(slot[CCMD_IN_SLOT_W-1:0]))
          else
            $error(
                "opf_chk: activation slot %0d read without a recent command holding its ticket",
                slot
            );
        end
      end
      for (int b = 0; b < SPAD_WGT_BANKS; b++) begin
        if (opf_wgt_rd_en[b]) begin
          automatic logic slot = opf_wgt_rd_addr[b*SPAD_WGT_AW+SPAD_WGT_AW-1];
          assert (tok_wgt_full[slot])
          else $error("opf_chk: weight slot %0d read while not full", slot);
          assert (wgt_slot_known(slot))
          else $error("opf_chk: weight slot %0d is not named by a recent command", slot);
        end
      end
    end
  end

  // Check half-rate bank use
  genvar gb;
  generate
    for (gb = 0; gb < 8; gb++) begin : gen_act_half
      assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
          opf_act_rd_en[gb] |=> !opf_act_rd_en[gb])
      else $error("opf_chk: activation bank %0d read on two consecutive cycles", gb);
    end
    for (gb = 0; gb < 4; gb++) begin : gen_wgt_half
      assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
          opf_wgt_rd_en[gb] |=> !opf_wgt_rd_en[gb])
      else $error("opf_chk: weight bank %0d read on two consecutive cycles", gb);
    end
  endgenerate

  // Check that handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_cmp_valid && !opf_cmp_ready |=> cmd_cmp_valid && $stable(
      cmd_cmp_cmd
  ))
  else $error("opf_chk: compute command dropped or changed before acceptance");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_set_valid && !tenc_set_ready |=> opf_set_valid && $stable(
      opf_set_act
  ) && $stable(
      opf_set_wgt
  ) && $stable(
      opf_set_wgt_reuse
  ) && $stable(
      opf_set_lmin
  ) && $stable(
      opf_set_acc
  ) && $stable(
      opf_set_first
  ) && $stable(
      opf_set_last
  ) && $stable(
      opf_set_row_mask
  ) && $stable(
      opf_set_col_mask
  ) && $stable(
      opf_set_tag
  ))
  else $error("opf_chk: operand set dropped or changed before acceptance");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_pass_valid && !post_pass_ready |=> opf_pass_valid && $stable(
      opf_pass
  ))
  else $error("opf_chk: pass record dropped or changed before acceptance");

  // Check first and last set order
  logic chk_in_pass;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_in_pass <= 1'b0;
    else if (cmd_clear) chk_in_pass <= 1'b0;
    else if (opf_set_valid && tenc_set_ready) chk_in_pass <= !opf_set_last;
  end

  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_set_valid && tenc_set_ready |-> (opf_set_first == !chk_in_pass))
  else $error("opf_chk: first set flag out of order");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_set_valid |-> opf_set_lmin >= 7'd4)
  else $error("opf_chk: step length below 4");

endmodule

bind wf_opf wf_opf_chk #(
    .CMD_BITS (CCMD_W),
    .PASS_BITS(PASS_W)
) u_opf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_cmp_valid    (cmd_cmp_valid),
    .cmd_cmp_cmd      (cmd_cmp_cmd),
    .opf_cmp_ready    (opf_cmp_ready),
    .cmd_clear        (cmd_clear),
    .tok_act_use      (tok_act_use),
    .tok_act_full     (tok_act_full),
    .tok_act_rows     (tok_act_rows),
    .tok_wgt_full     (tok_wgt_full),
    .opf_act_rd_en    (opf_act_rd_en),
    .opf_act_rd_addr  (opf_act_rd_addr),
    .opf_wgt_rd_en    (opf_wgt_rd_en),
    .opf_wgt_rd_addr  (opf_wgt_rd_addr),
    .opf_set_valid    (opf_set_valid),
    .tenc_set_ready   (tenc_set_ready),
    .opf_set_act      (opf_set_act),
    .opf_set_wgt      (opf_set_wgt),
    .opf_set_wgt_reuse(opf_set_wgt_reuse),
    .opf_set_lmin     (opf_set_lmin),
    .opf_set_acc      (opf_set_acc),
    .opf_set_first    (opf_set_first),
    .opf_set_last     (opf_set_last),
    .opf_set_row_mask (opf_set_row_mask),
    .opf_set_col_mask (opf_set_col_mask),
    .opf_set_tag      (opf_set_tag),
    .opf_pass_valid   (opf_pass_valid),
    .opf_pass         (opf_pass),
    .post_pass_ready  (post_pass_ready)
);
