// Store sequencer checker

module wf_dma_wr_seq_chk #(
    parameter int SLOTS  = 4,
    parameter int ROWS_W = 8,
    parameter int SLOT_W = 2,
    parameter int ROW_W  = 10
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    gen,
    input logic [      SLOT_W-1:0] sq_slot,
    input logic [       ROW_W-1:0] sq_r,
    input logic [       SLOTS-1:0] tok_act_full,
    input logic [SLOTS*ROWS_W-1:0] tok_out_rows,
    input logic [       SLOTS-1:0] dma_act_release
);

  logic [ROWS_W-1:0] slot_rows;
  assign slot_rows = tok_out_rows[sq_slot*ROWS_W+:ROWS_W];

  // Read only rows the post-processor has completed
  a_row_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gen |-> tok_act_full[sq_slot] || (ROW_W'(slot_rows) > sq_r))
  else
    $error(
        "wf_dma_wr_seq_chk: store reads row %0d of slot %0d with %0d rows completed",
        sq_r,
        sq_slot,
        slot_rows
    );

  // Release only a full slot
  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |dma_act_release |-> (dma_act_release & ~tok_act_full) == '0)
  else $error("wf_dma_wr_seq_chk: store released slot %b before its fill", dma_act_release);

endmodule

bind wf_dma_wr_seq wf_dma_wr_seq_chk #(
    .SLOTS (SPAD_ACT_SLOTS),
    .ROWS_W(SPAD_ROWS_W),
    .SLOT_W(WCMD_SLOT_W),
    .ROW_W (WCMD_ROWS_W)
) u_seq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .gen            (gen),
    .sq_slot        (sq_slot),
    .sq_r           (sq_r),
    .tok_act_full   (tok_act_full),
    .tok_out_rows   (tok_out_rows),
    .dma_act_release(dma_act_release)
);
