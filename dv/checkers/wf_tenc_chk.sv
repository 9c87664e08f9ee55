// Term encoder checker

module wf_tenc_chk (
    clk,
    rst_n,
    cmd_clear,
    opf_set_valid,
    tenc_set_ready,
    opf_set_act,
    opf_set_wgt,
    opf_set_wgt_reuse,
    opf_set_lmin,
    opf_set_acc,
    opf_set_first,
    opf_set_last,
    opf_set_row_mask,
    opf_set_col_mask,
    opf_set_tag,
    tenc_col_valid,
    tenc_col_sign,
    tenc_col_exp,
    tenc_row_valid,
    tenc_row_sign,
    tenc_row_exp,
    tenc_cyc_valid,
    tenc_stat_start,
    post_drain_ack,
    tenc_act_pos,
    tenc_act_neg,
    tenc_wgt_pos,
    tenc_wgt_neg,
    tenc_start,
    tenc_first_s1,
    tenc_last_s1,
    tenc_credit,
    tenc_left,
    tenc_sched_done,
    tenc_engine_free
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire opf_set_valid;
  input wire tenc_set_ready;
  input wire [NPU_COL_OPD_W-1:0] opf_set_act;
  input wire [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  input wire opf_set_wgt_reuse;
  input wire [NPU_LEN_W-1:0] opf_set_lmin;
  input wire opf_set_acc;
  input wire opf_set_first;
  input wire opf_set_last;
  input wire [NPU_ROWS-1:0] opf_set_row_mask;
  input wire [NPU_COLS-1:0] opf_set_col_mask;
  input wire [NPU_TAG_W-1:0] opf_set_tag;
  input wire [NPU_COL_LANES-1:0] tenc_col_valid;
  input wire [NPU_COL_LANES-1:0] tenc_col_sign;
  input wire [NPU_COL_LANES*NPU_EXP_W-1:0] tenc_col_exp;
  input wire [NPU_ROW_LANES-1:0] tenc_row_valid;
  input wire [NPU_ROW_LANES-1:0] tenc_row_sign;
  input wire [NPU_ROW_LANES*NPU_EXP_W-1:0] tenc_row_exp;
  input wire tenc_cyc_valid;
  input wire tenc_stat_start;
  input wire post_drain_ack;
  input wire [NPU_COL_OPD_W-1:0] tenc_act_pos;
  input wire [NPU_COL_OPD_W-1:0] tenc_act_neg;
  input wire [NPU_ROW_OPD_W-1:0] tenc_wgt_pos;
  input wire [NPU_ROW_OPD_W-1:0] tenc_wgt_neg;
  input wire tenc_start;
  input wire tenc_first_s1;
  input wire tenc_last_s1;
  input wire [1:0] tenc_credit;
  input wire [NPU_LEN_W-1:0] tenc_left;
  input wire tenc_sched_done;
  input wire tenc_engine_free;

  localparam integer PE_LANES = NPU_ROWS * NPU_COLS * NPU_LANES;

  // Signed value of a digit set
  function automatic int digit_value(input logic [NPU_OPD_W-1:0] pos,
                                     input logic [NPU_OPD_W-1:0] neg);
    int value = 0;
    for (int i = 0; i < NPU_OPD_W; i++) begin
      if (pos[i]) value += (1 << i);
      if (neg[i]) value -= (1 << i);
    end
    return value;
  endfunction

  // Operand set handshake
  a_set_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_set_valid && !tenc_set_ready |=> opf_set_valid);
  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_set_valid && !tenc_set_ready |=> $stable(
      {
        opf_set_act,
        opf_set_wgt,
        opf_set_wgt_reuse,
        opf_set_lmin,
        opf_set_acc,
        opf_set_first,
        opf_set_last,
        opf_set_row_mask,
        opf_set_col_mask,
        opf_set_tag
      }
  ));

  // Capture operands as accepted, keeping the earlier weights for a reused set
  logic [NPU_COL_OPD_W-1:0] chk_act;
  logic [NPU_ROW_OPD_W-1:0] chk_wgt;
  logic                     chk_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_loaded <= 1'b0;
    end else begin
      chk_loaded <= opf_set_valid && tenc_set_ready;
      if (opf_set_valid && tenc_set_ready) begin
        chk_act <= opf_set_act;
        if (!opf_set_wgt_reuse) chk_wgt <= opf_set_wgt;
      end
    end
  end

  // Recoded stage sums back, in non-adjacent form
  for (genvar i = 0; i < NPU_COL_LANES; i++) begin : g_act
    wire [NPU_OPD_W-1:0] pos = tenc_act_pos[i*NPU_OPD_W+:NPU_OPD_W];
    wire [NPU_OPD_W-1:0] neg = tenc_act_neg[i*NPU_OPD_W+:NPU_OPD_W];
    wire [NPU_OPD_W-1:0] digits = pos | neg;
    a_sum :
    assert property (@(posedge clk) disable iff (!rst_n) chk_loaded |-> digit_value(
        pos, neg
    ) == int'($signed(
        chk_act[i*NPU_OPD_W+:NPU_OPD_W]
    )));
    a_naf :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_loaded |-> (pos & neg) == '0 && (digits & (digits >> 1)) == '0);
  end

  for (genvar i = 0; i < NPU_ROW_LANES; i++) begin : g_wgt
    wire [NPU_OPD_W-1:0] pos = tenc_wgt_pos[i*NPU_OPD_W+:NPU_OPD_W];
    wire [NPU_OPD_W-1:0] neg = tenc_wgt_neg[i*NPU_OPD_W+:NPU_OPD_W];
    wire [NPU_OPD_W-1:0] digits = pos | neg;
    a_sum :
    assert property (@(posedge clk) disable iff (!rst_n) chk_loaded |-> digit_value(
        pos, neg
    ) == int'($signed(
        chk_wgt[i*NPU_OPD_W+:NPU_OPD_W]
    )));
    a_naf :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_loaded |-> (pos & neg) == '0 && (digits & (digits >> 1)) == '0);
  end

  // Held lanes keep sign and exponent
  for (genvar i = 0; i < NPU_COL_LANES; i++) begin : g_col_hold
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !tenc_col_valid[i] |-> $stable(
        tenc_col_sign[i]
    ) && $stable(
        tenc_col_exp[i*NPU_EXP_W+:NPU_EXP_W]
    ));
  end

  for (genvar i = 0; i < NPU_ROW_LANES; i++) begin : g_row_hold
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !tenc_row_valid[i] |-> $stable(
        tenc_row_sign[i]
    ) && $stable(
        tenc_row_exp[i*NPU_EXP_W+:NPU_EXP_W]
    ));
  end

  // Terms only on step cycles
  a_col_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tenc_cyc_valid |-> tenc_col_valid == '0);
  a_row_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tenc_cyc_valid |-> tenc_row_valid == '0);

  // Drain credits
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tenc_credit <= 2'd2);
  a_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      post_drain_ack |-> tenc_credit != 2'd0);
  a_credit_rule :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      tenc_start && tenc_last_s1 |-> tenc_credit - 2'(!tenc_first_s1) == 2'd0);

  // The decision registered a cycle ahead holds in the cycle it starts
  a_start_rule :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      tenc_start |-> tenc_sched_done && tenc_engine_free);

  // Count term pairs per PE lane and compare on each step's last cycle
  int chk_act_terms[NPU_COL_LANES];
  int chk_wgt_terms[NPU_ROW_LANES];
  int chk_pairs[PE_LANES];

  always @(posedge clk) begin
    if (rst_n && !cmd_clear && tenc_cyc_valid) begin
      for (int r = 0; r < NPU_ROWS; r++) begin
        for (int c = 0; c < NPU_COLS; c++) begin
          for (int l = 0; l < NPU_LANES; l++) begin
            if (tenc_stat_start) chk_pairs[(r*NPU_COLS+c)*NPU_LANES+l] = 0;
            if (tenc_col_valid[c*NPU_LANES+l] && tenc_row_valid[r*NPU_LANES+l])
              chk_pairs[(r*NPU_COLS+c)*NPU_LANES+l]++;
            if (tenc_left == '0) begin
              a_pairs :
              assert (chk_pairs[(r*NPU_COLS+c)*NPU_LANES+l] ==
                  chk_act_terms[c*NPU_LANES+l] * chk_wgt_terms[r*NPU_LANES+l])
              else
                $error(
                    "PE(%0d,%0d) lane %0d saw %0d term pairs, expected %0d",
                    r,
                    c,
                    l,
                    chk_pairs[(r*NPU_COLS+c)*NPU_LANES+l],
                    chk_act_terms[c*NPU_LANES+l] * chk_wgt_terms[r*NPU_LANES+l]
                );
            end
          end
        end
      end
    end
    if (tenc_start) begin
      for (int i = 0; i < NPU_COL_LANES; i++)
      chk_act_terms[i] =
          $countones(tenc_act_pos[i*NPU_OPD_W+:NPU_OPD_W] | tenc_act_neg[i*NPU_OPD_W+:NPU_OPD_W]);
      for (int i = 0; i < NPU_ROW_LANES; i++)
      chk_wgt_terms[i] =
          $countones(tenc_wgt_pos[i*NPU_OPD_W+:NPU_OPD_W] | tenc_wgt_neg[i*NPU_OPD_W+:NPU_OPD_W]);
    end
  end

endmodule

bind wf_tenc wf_tenc_chk u_wf_tenc_chk (.*);
