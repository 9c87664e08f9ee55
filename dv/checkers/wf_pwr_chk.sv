// Power control checkers
`timescale 1ns / 1ps

// PE clock gates against the row and column masks
module wf_pe_gate_chk #(
    parameter int ROWS = 8,
    parameter int COLS = 8,
    parameter int SETTLE = 5,
    parameter int DRAIN_LAG = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cmd_clear,
    input logic                 regs_pwr_en,
    input logic                 tenc_cyc_valid,
    input logic                 tenc_cyc_last,
    input logic [     ROWS-1:0] tenc_row_mask,
    input logic [     COLS-1:0] tenc_col_mask,
    input logic [ROWS*COLS-1:0] pe_gclk
);

  localparam int PES = ROWS * COLS;

  int error_count = 0;
  string first_error = "";
  longint cycle = 0;
  longint gated_cycles = 0;
  longint pe_cycles = 0;
  longint drain_edges = 0;
  int longest_tail = 0;
  int since_last = DRAIN_LAG + 1;

  // Edges of each gated clock
  longint edges[PES];
  longint edges_seen[PES];
  int idle[PES];

  for (genvar pe = 0; pe < PES; pe++) begin : g_edges
    initial edges[pe] = 0;
    always @(posedge pe_gclk[pe]) edges[pe]++;
  end

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") first_error = $sformatf("PE gate checker at cycle %0d: %s", cycle, text);
    $error("%s", text);
  endfunction

  // Judge the edges of each rising clock edge at the following falling edge. A PE is idle
  // while no step runs or its row or column is masked. Its lane, histogram, two tree stages
  // and accumulator take the last products within SETTLE edges, because a step ends with a
  // window flush. A PE idle for longer may not be clocked, and an edge within DRAIN_LAG
  // cycles of a pass end is reported as a drain copy.
  always @(negedge clk) begin
    cycle++;
    since_last = tenc_cyc_last ? 0 : (since_last > DRAIN_LAG ? since_last : since_last + 1);
    for (int pe = 0; pe < PES; pe++) begin
      bit edge_now;
      bit active;
      edge_now = edges[pe] != edges_seen[pe];
      edges_seen[pe] = edges[pe];
      active = tenc_cyc_valid && tenc_row_mask[pe/COLS] && tenc_col_mask[pe%COLS];
      if (!rst_n || cmd_clear) begin
        idle[pe] = 0;
      end else begin
        if (edge_now && regs_pwr_en && idle[pe] >= SETTLE) begin
          if (since_last <= DRAIN_LAG) begin
            drain_edges++;
            report($sformatf(
                   "masked PE row %0d column %0d clocked for a drain copy", pe / COLS, pe % COLS));
          end else begin
            report($sformatf(
                   "PE row %0d column %0d clocked after %0d idle cycles",
                   pe / COLS,
                   pe % COLS,
                   idle[pe]
                   ));
          end
        end else if (edge_now && regs_pwr_en && idle[pe] > longest_tail) begin
          longest_tail = idle[pe];
        end
        if (regs_pwr_en) begin
          if (!edge_now) gated_cycles++;
          pe_cycles++;
        end
        idle[pe] = active ? 0 : idle[pe] + 1;
      end
    end
  end

  final
    $display(
        "wf_pe_gate_chk: %0d of %0d PE-cycles gated, %0d drain edges of masked PEs, longest tail %0d",
        gated_cycles,
        pe_cycles,
        drain_edges,
        longest_tail
    );

endmodule

// Term buses of idle serializers
module wf_tenc_hold_chk #(
    parameter int ROWS  = 8,
    parameter int COLS  = 8,
    parameter int LANES = 16,
    parameter int EXP_W = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cmd_clear,
    input logic [      COLS*LANES-1:0] tenc_col_valid,
    input logic [      COLS*LANES-1:0] tenc_col_sign,
    input logic [COLS*LANES*EXP_W-1:0] tenc_col_exp,
    input logic [      ROWS*LANES-1:0] tenc_row_valid,
    input logic [      ROWS*LANES-1:0] tenc_row_sign,
    input logic [ROWS*LANES*EXP_W-1:0] tenc_row_exp,
    input logic                        tenc_cyc_valid,
    input logic [            ROWS-1:0] tenc_row_mask,
    input logic [            COLS-1:0] tenc_col_mask
);

  logic history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history <= 1'b0;
    else history <= !cmd_clear;
  end

  function automatic logic [COLS*LANES*EXP_W-1:0] widen(input logic [COLS*LANES-1:0] lanes);
    for (int i = 0; i < COLS * LANES; i++) widen[i*EXP_W+:EXP_W] = {EXP_W{lanes[i]}};
  endfunction

  function automatic logic [COLS*LANES-1:0] spread(input logic [COLS-1:0] mask);
    for (int i = 0; i < COLS * LANES; i++) spread[i] = mask[i/LANES];
  endfunction

  // Hold sign and exponent with valid low
  a_col_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   history |-> ((~tenc_col_valid & (tenc_col_sign ^ $past(
      tenc_col_sign
  ))) == 0 && (widen(
      ~tenc_col_valid
  ) & (tenc_col_exp ^ $past(
      tenc_col_exp
  ))) == 0))
  else $error("column term bus of an idle lane changed");

  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   history |-> ((~tenc_row_valid & (tenc_row_sign ^ $past(
      tenc_row_sign
  ))) == 0 && (widen(
      ~tenc_row_valid
  ) & (tenc_row_exp ^ $past(
      tenc_row_exp
  ))) == 0))
  else $error("row term bus of an idle lane changed");

  // No terms outside a step or in masked rows and columns
  a_col_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (tenc_col_valid & ~(tenc_cyc_valid ? spread(
      tenc_col_mask
  ) : '0)) == 0)
  else $error("term on a masked column lane");

  a_row_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (tenc_row_valid & ~(tenc_cyc_valid ? spread(
      tenc_row_mask
  ) : '0)) == 0)
  else $error("term on a masked row lane");

endmodule

// Bank sleep against the slot-use flags and the slots of open layers
module wf_pwr_sleep_chk #(
    parameter int ABANKS = 8,
    parameter int WBANKS = 4,
    parameter int SLOTS  = 4,
    parameter int SLACK  = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                regs_pwr_en,
    input logic                cmd_busy,
    input logic [   SLOTS-1:0] cmd_act_slot_use,
    input logic [2*ABANKS-1:0] pwr_act_sleep,
    input logic [  WBANKS-1:0] pwr_wgt_sleep
);

  longint act_sleep_cycles = 0;
  longint wgt_sleep_cycles = 0;
  logic [SLOTS-1:0] open_slots;
  int unnamed[SLOTS];
  logic history;

  // Slot s lies at words 192 s to 192 s + 191 of every bank: slots 0 to 2 touch the 512-word
  // macro (even bit of a bank) and slots 2 and 3 the 256-word macro (odd bit).
  function automatic logic [2*ABANKS-1:0] expected_sleep(input logic [SLOTS-1:0] use_flags,
                                                         input logic enable);
    logic low_used, high_used;
    low_used  = |use_flags[2:0];
    high_used = |use_flags[3:2];
    for (int bank = 0; bank < ABANKS; bank++)
    expected_sleep[2*bank+:2] = enable ? {!high_used, !low_used} : 2'b00;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history <= 1'b0;
    else history <= 1'b1;
  end

  // Count sleeping macro-cycles for the status of each layer
  always @(posedge clk) begin
    if (rst_n) begin
      act_sleep_cycles += $countones(pwr_act_sleep);
      wgt_sleep_cycles += $countones(pwr_wgt_sleep);
    end
  end

  // Follow the flags one cycle later once they have settled
  a_act_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) (history && $stable(
      cmd_act_slot_use
  ) && $stable(
      regs_pwr_en
  )) |=> pwr_act_sleep == expected_sleep(
      $past(cmd_act_slot_use), $past(regs_pwr_en)
  ))
  else $error("activation macros asleep %b with slot use %b", pwr_act_sleep, cmd_act_slot_use);

  a_wgt_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) (history && $stable(
      cmd_busy
  ) && $stable(
      regs_pwr_en
  )) |=> (!$past(
      regs_pwr_en
  ) ? pwr_wgt_sleep == '0 : ($past(
      cmd_busy
  ) || pwr_wgt_sleep == '1)))
  else $error("weight macros asleep %b, busy %b", pwr_wgt_sleep, cmd_busy);

  // A slot kept in use must be named by a layer whose descriptor was fetched and whose
  // status record is not yet written, as the testbench monitor tracks them.
  always @(posedge clk) begin
    open_slots = tb_top.u_mon.open_slots;
    for (int slot = 0; slot < SLOTS; slot++) begin
      unnamed[slot] = (rst_n && cmd_act_slot_use[slot] && !open_slots[slot]) ?
          unnamed[slot] + 1 : 0;
      if (unnamed[slot] == SLACK)
        $error(
            "slot %0d kept in use, so its macros stay awake, with no open layer naming it", slot
        );
    end
  end

endmodule

bind wf_pe_array wf_pe_gate_chk #(
    .ROWS(NPU_ROWS),
    .COLS(NPU_COLS)
) u_pe_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_clear(cmd_clear),
    .regs_pwr_en(regs_pwr_en),
    .tenc_cyc_valid(tenc_cyc_valid),
    .tenc_cyc_last(tenc_cyc_last),
    .tenc_row_mask(tenc_row_mask),
    .tenc_col_mask(tenc_col_mask),
    .pe_gclk({
      g_row[7].g_col[7].u_clk_gate.gclk,
      g_row[7].g_col[6].u_clk_gate.gclk,
      g_row[7].g_col[5].u_clk_gate.gclk,
      g_row[7].g_col[4].u_clk_gate.gclk,
      g_row[7].g_col[3].u_clk_gate.gclk,
      g_row[7].g_col[2].u_clk_gate.gclk,
      g_row[7].g_col[1].u_clk_gate.gclk,
      g_row[7].g_col[0].u_clk_gate.gclk,
      g_row[6].g_col[7].u_clk_gate.gclk,
      g_row[6].g_col[6].u_clk_gate.gclk,
      g_row[6].g_col[5].u_clk_gate.gclk,
      g_row[6].g_col[4].u_clk_gate.gclk,
      g_row[6].g_col[3].u_clk_gate.gclk,
      g_row[6].g_col[2].u_clk_gate.gclk,
      g_row[6].g_col[1].u_clk_gate.gclk,
      g_row[6].g_col[0].u_clk_gate.gclk,
      g_row[5].g_col[7].u_clk_gate.gclk,
      g_row[5].g_col[6].u_clk_gate.gclk,
      g_row[5].g_col[5].u_clk_gate.gclk,
      g_row[5].g_col[4].u_clk_gate.gclk,
      g_row[5].g_col[3].u_clk_gate.gclk,
      g_row[5].g_col[2].u_clk_gate.gclk,
      g_row[5].g_col[1].u_clk_gate.gclk,
      g_row[5].g_col[0].u_clk_gate.gclk,
      g_row[4].g_col[7].u_clk_gate.gclk,
      g_row[4].g_col[6].u_clk_gate.gclk,
      g_row[4].g_col[5].u_clk_gate.gclk,
      g_row[4].g_col[4].u_clk_gate.gclk,
      g_row[4].g_col[3].u_clk_gate.gclk,
      g_row[4].g_col[2].u_clk_gate.gclk,
      g_row[4].g_col[1].u_clk_gate.gclk,
      g_row[4].g_col[0].u_clk_gate.gclk,
      g_row[3].g_col[7].u_clk_gate.gclk,
      g_row[3].g_col[6].u_clk_gate.gclk,
      g_row[3].g_col[5].u_clk_gate.gclk,
      g_row[3].g_col[4].u_clk_gate.gclk,
      g_row[3].g_col[3].u_clk_gate.gclk,
      g_row[3].g_col[2].u_clk_gate.gclk,
      g_row[3].g_col[1].u_clk_gate.gclk,
      g_row[3].g_col[0].u_clk_gate.gclk,
      g_row[2].g_col[7].u_clk_gate.gclk,
      g_row[2].g_col[6].u_clk_gate.gclk,
      g_row[2].g_col[5].u_clk_gate.gclk,
      g_row[2].g_col[4].u_clk_gate.gclk,
      g_row[2].g_col[3].u_clk_gate.gclk,
      g_row[2].g_col[2].u_clk_gate.gclk,
      g_row[2].g_col[1].u_clk_gate.gclk,
      g_row[2].g_col[0].u_clk_gate.gclk,
      g_row[1].g_col[7].u_clk_gate.gclk,
      g_row[1].g_col[6].u_clk_gate.gclk,
      g_row[1].g_col[5].u_clk_gate.gclk,
      g_row[1].g_col[4].u_clk_gate.gclk,
      g_row[1].g_col[3].u_clk_gate.gclk,
      g_row[1].g_col[2].u_clk_gate.gclk,
      g_row[1].g_col[1].u_clk_gate.gclk,
      g_row[1].g_col[0].u_clk_gate.gclk,
      g_row[0].g_col[7].u_clk_gate.gclk,
      g_row[0].g_col[6].u_clk_gate.gclk,
      g_row[0].g_col[5].u_clk_gate.gclk,
      g_row[0].g_col[4].u_clk_gate.gclk,
      g_row[0].g_col[3].u_clk_gate.gclk,
      g_row[0].g_col[2].u_clk_gate.gclk,
      g_row[0].g_col[1].u_clk_gate.gclk,
      g_row[0].g_col[0].u_clk_gate.gclk
    })
);

bind wf_tenc wf_tenc_hold_chk #(
    .ROWS (NPU_ROWS),
    .COLS (NPU_COLS),
    .LANES(NPU_LANES),
    .EXP_W(NPU_EXP_W)
) u_tenc_hold_chk (.*);

bind wf_pwr wf_pwr_sleep_chk #(
    .ABANKS(SPAD_ACT_BANKS),
    .WBANKS(SPAD_WGT_BANKS),
    .SLOTS (SPAD_ACT_SLOTS)
) u_pwr_sleep_chk (.*);
