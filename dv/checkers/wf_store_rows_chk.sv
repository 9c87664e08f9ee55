// Completed-row count at each store release

module wf_store_rows_chk #(
    parameter int SLOTS  = 4,
    parameter int ROWS_W = 8,
    parameter int SLOT_W = 2,
    parameter int ROW_W  = 10
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [      SLOT_W-1:0] sq_slot,
    input logic [       ROW_W-1:0] sq_rows_m1,
    input logic                    sq_empty,
    input logic [SLOTS*ROWS_W-1:0] tok_out_rows,
    input logic [       SLOTS-1:0] dma_act_release
);

  logic [ROWS_W-1:0] slot_rows;
  assign slot_rows = tok_out_rows[sq_slot*ROWS_W+:ROWS_W];

  // Release a stored tile only with every one of its rows counted as completed.
  // The post-processor counts rows and the store reads them, so this holds only
  // with both in place, at the top level.
  a_rows_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_act_release[sq_slot] && !sq_empty |-> ROW_W'(slot_rows) == sq_rows_m1 + 1'b1)
  else
    $error(
        "wf_store_rows_chk: store of %0d rows released slot %0d with %0d rows completed",
        sq_rows_m1 + 1'b1,
        sq_slot,
        slot_rows
    );

endmodule

bind wf_dma_wr_seq wf_store_rows_chk #(
    .SLOTS (SPAD_ACT_SLOTS),
    .ROWS_W(SPAD_ROWS_W),
    .SLOT_W(WCMD_SLOT_W),
    .ROW_W (WCMD_ROWS_W)
) u_rows_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sq_slot        (sq_slot),
    .sq_rows_m1     (sq_rows_m1),
    .sq_empty       (sq_empty),
    .tok_out_rows   (tok_out_rows),
    .dma_act_release(dma_act_release)
);
