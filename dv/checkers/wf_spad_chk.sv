// Scratchpad checkers

module wf_spad_chk (
    clk,
    rst_n,
    opf_act_rd_en,
    opf_wgt_rd_en,
    dma_act_rd_valid,
    spad_dma_rd_ready,
    spad_dma_rd_data_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Operand fetch may use at most half of a bank's cycles in any window of this length
  parameter int WINDOW = 16;

  input wire clk;
  input wire rst_n;
  input wire [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  input wire [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  input wire dma_act_rd_valid;
  input wire spad_dma_rd_ready;
  input wire spad_dma_rd_data_valid;

  // Words never return without a request
  int chk_rd_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_rd_open <= 0;
    else
      chk_rd_open <= chk_rd_open + int'(dma_act_rd_valid && spad_dma_rd_ready) -
        int'(spad_dma_rd_data_valid);
  end

  a_rd_return :
  assert property (@(posedge clk) disable iff (!rst_n) spad_dma_rd_data_valid |-> chk_rd_open > 0);

  // Bank occupancy by operand fetch over a sliding window
  logic [WINDOW-1:0] chk_act_history[SPAD_ACT_BANKS];
  logic [WINDOW-1:0] chk_wgt_history[SPAD_WGT_BANKS];
  int chk_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycles <= 0;
      for (int b = 0; b < SPAD_ACT_BANKS; b++) chk_act_history[b] <= '0;
      for (int b = 0; b < SPAD_WGT_BANKS; b++) chk_wgt_history[b] <= '0;
    end else begin
      chk_cycles <= chk_cycles + 1;
      for (int b = 0; b < SPAD_ACT_BANKS; b++)
      chk_act_history[b] <= {chk_act_history[b][WINDOW-2:0], opf_act_rd_en[b]};
      for (int b = 0; b < SPAD_WGT_BANKS; b++)
      chk_wgt_history[b] <= {chk_wgt_history[b][WINDOW-2:0], opf_wgt_rd_en[b]};
    end
  end

  for (genvar b = 0; b < SPAD_ACT_BANKS; b++) begin : g_act_share
    a_half :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {chk_act_history[b][WINDOW-2:0], opf_act_rd_en[b]}
    ) <= WINDOW / 2)
    else
      $error(
          "operand fetch used activation bank %0d more than %0d of %0d cycles",
          b,
          WINDOW / 2,
          WINDOW
      );
  end

  for (genvar b = 0; b < SPAD_WGT_BANKS; b++) begin : g_wgt_share
    a_half :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {chk_wgt_history[b][WINDOW-2:0], opf_wgt_rd_en[b]}
    ) <= WINDOW / 2)
    else
      $error(
          "operand fetch used weight bank %0d more than %0d of %0d cycles", b, WINDOW / 2, WINDOW
      );
  end

endmodule

module wf_spad_act_bank_chk (
    clk,
    rst_n,
    bank_sleep,
    opf_rd_en,
    opf_rd_addr,
    post_wr_valid,
    post_wr_addr,
    bank_post_wr_ready,
    bank_post_wr_done,
    dma_wr_valid,
    dma_wr_addr,
    bank_dma_wr_ready,
    bank_dma_wr_done,
    dma_rd_valid,
    dma_rd_addr,
    post_go,
    dma_go,
    rd_go,
    macro_men,
    post_q_level,
    dma_q_level,
    rd_q_ready,
    rd_data_ready,
    dma_rd_s1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LOW_AW = 9;

  input wire clk;
  input wire rst_n;
  input wire [1:0] bank_sleep;
  input wire opf_rd_en;
  input wire [SPAD_ACT_AW-1:0] opf_rd_addr;
  input wire post_wr_valid;
  input wire [SPAD_ACT_AW-1:0] post_wr_addr;
  input wire bank_post_wr_ready;
  input wire bank_post_wr_done;
  input wire dma_wr_valid;
  input wire [SPAD_ACT_AW-1:0] dma_wr_addr;
  input wire bank_dma_wr_ready;
  input wire bank_dma_wr_done;
  input wire dma_rd_valid;
  input wire [SPAD_ACT_AW-1:0] dma_rd_addr;
  input wire post_go;
  input wire dma_go;
  input wire rd_go;
  input wire [1:0] macro_men;
  input wire [$clog2(SPAD_WQ_DEPTH):0] post_q_level;
  input wire [$clog2(SPAD_WQ_DEPTH):0] dma_q_level;
  input wire rd_q_ready;
  input wire rd_data_ready;
  input wire dma_rd_s1;

  // One access per bank and cycle, never to a sleeping macro
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {opf_rd_en, post_go, dma_go, rd_go}
  ));
  a_one_macro :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(macro_men));
  a_sleep_enable :
  assert property (@(posedge clk) disable iff (!rst_n) (macro_men & bank_sleep) == 2'b00);
  a_sleep_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_rd_en |-> !bank_sleep[opf_rd_addr[LOW_AW]])
  else $error("operand fetch read of a sleeping macro at address %0d", opf_rd_addr);

  // Addresses inside the bank
  a_opf_range :
  assert property (@(posedge clk) disable iff (!rst_n) opf_rd_en |-> opf_rd_addr < SPAD_ACT_DEPTH);
  a_post_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_wr_valid |-> post_wr_addr < SPAD_ACT_DEPTH);
  a_dma_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_valid |-> dma_wr_addr < SPAD_ACT_DEPTH);
  a_dma_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_valid |-> dma_rd_addr < SPAD_ACT_DEPTH);

  // Every accepted write leaves its queue exactly once
  int chk_post_in;
  int chk_post_done;
  int chk_dma_in;
  int chk_dma_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_post_in   <= 0;
      chk_post_done <= 0;
      chk_dma_in    <= 0;
      chk_dma_done  <= 0;
    end else begin
      chk_post_in   <= chk_post_in + int'(post_wr_valid && bank_post_wr_ready);
      chk_post_done <= chk_post_done + int'(bank_post_wr_done);
      chk_dma_in    <= chk_dma_in + int'(dma_wr_valid && bank_dma_wr_ready);
      chk_dma_done  <= chk_dma_done + int'(bank_dma_wr_done);
    end
  end

  a_post_bound :
  assert property (@(posedge clk) disable iff (!rst_n) post_q_level <= SPAD_WQ_DEPTH);
  a_dma_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dma_q_level <= SPAD_WQ_DEPTH);
  a_post_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_post_in - chk_post_done == int'(post_q_level) + int'(bank_post_wr_done));
  a_dma_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_dma_in - chk_dma_done == int'(dma_q_level) + int'(bank_dma_wr_done));

  // DMA reads only enter with room to return
  a_rd_room :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_valid |-> rd_q_ready);
  a_rd_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_s1 |-> rd_data_ready);

endmodule

module wf_spad_wgt_bank_chk (
    clk,
    rst_n,
    bank_sleep,
    opf_rd_en,
    dma_wr_valid,
    bank_dma_wr_ready,
    bank_dma_wr_done,
    dma_go,
    macro_men,
    dma_q_level
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bank_sleep;
  input wire opf_rd_en;
  input wire dma_wr_valid;
  input wire bank_dma_wr_ready;
  input wire bank_dma_wr_done;
  input wire dma_go;
  input wire macro_men;
  input wire [$clog2(SPAD_WQ_DEPTH):0] dma_q_level;

  // One access per cycle, never to a sleeping macro
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(opf_rd_en && dma_go));
  a_sleep_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !(macro_men && bank_sleep));
  a_sleep_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(opf_rd_en && bank_sleep));

  // Every accepted write leaves the queue exactly once
  int chk_dma_in;
  int chk_dma_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_dma_in   <= 0;
      chk_dma_done <= 0;
    end else begin
      chk_dma_in   <= chk_dma_in + int'(dma_wr_valid && bank_dma_wr_ready);
      chk_dma_done <= chk_dma_done + int'(bank_dma_wr_done);
    end
  end

  a_dma_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dma_q_level <= SPAD_WQ_DEPTH);
  a_dma_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_dma_in - chk_dma_done == int'(dma_q_level) + int'(bank_dma_wr_done));

endmodule

bind wf_spad wf_spad_chk u_wf_spad_chk (.*);
bind wf_spad_act_bank wf_spad_act_bank_chk u_wf_spad_act_bank_chk (.*);
bind wf_spad_wgt_bank wf_spad_wgt_bank_chk u_wf_spad_wgt_bank_chk (.*);
