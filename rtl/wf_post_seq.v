// Post-processor pass sequencer

module wf_post_seq (
    clk,
    rst_n,
    cmd_flush,
    cmd_clear,
    seq_advance,
    seq_head_valid,
    seq_head_pool,
    seq_head_nrows,
    seq_head_ncols,
    seq_head_slot,
    seq_head_ticket,
    tok_act_use,
    tok_act_full,
    arr_drain_valid,
    seq_emit,
    seq_pixel,
    seq_write,
    seq_first,
    seq_last,
    seq_col,
    seq_row,
    seq_col_copy,
    seq_row_copy,
    seq_busy,
    post_drain_ack,
    post_stat_wait_slot
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COL_W = 3;
  localparam integer BYTE_W = 8;
  localparam integer COPIES = NPU_ROWS * NPU_ACC_W / BYTE_W;
  localparam integer COUNT_W = PASS_NCOLS_W;
  localparam [PASS_NROWS_W-1:0] TWO_ROWS = 2;

  input wire clk;
  input wire rst_n;
  input wire cmd_flush;
  input wire cmd_clear;
  input wire seq_advance;
  input wire seq_head_valid;
  input wire seq_head_pool;
  input wire [PASS_NROWS_W-1:0] seq_head_nrows;
  input wire [PASS_NCOLS_W-1:0] seq_head_ncols;
  input wire [PASS_OUT_SLOT_W-1:0] seq_head_slot;
  input wire [PASS_OUT_TICKET_W-1:0] seq_head_ticket;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire arr_drain_valid;
  output wire seq_emit;
  output wire seq_pixel;
  output wire seq_write;
  output wire seq_first;
  output wire seq_last;
  output wire [COL_W-1:0] seq_col;
  output wire seq_row;
  output wire [COPIES*COL_W-1:0] seq_col_copy;
  output wire [COPIES-1:0] seq_row_copy;
  output wire seq_busy;
  output wire post_drain_ack;
  output wire post_stat_wait_slot;

  reg seq_run;
  reg seq_ack;
  reg [COL_W-1:0] seq_col_q;
  reg seq_row_q;

  // Count the pixels that produce output
  // A pooled pass drops an odd last column and needs both rows.
  wire [COUNT_W-1:0] pass_cols = seq_head_pool ? {seq_head_ncols[COUNT_W-1:1], 1'b0} : seq_head_ncols;
  wire pass_two_rows = (seq_head_nrows == TWO_ROWS);
  wire pass_empty = (pass_cols == {COUNT_W{1'b0}}) | (seq_head_pool & ~pass_two_rows);

  // Check the output slot token
  wire [SPAD_TICKET_W-1:0] slot_use = tok_act_use[seq_head_slot*SPAD_TICKET_W+:SPAD_TICKET_W];
  wire slot_ready = (slot_use == seq_head_ticket) & ~tok_act_full[seq_head_slot];

  // Do not start in the cycle after an acknowledge, because the array still
  // shows the old drain as valid then.
  wire start_ready = ~seq_run & ~seq_ack & seq_head_valid & arr_drain_valid & ~cmd_flush;
  wire seq_start = start_ready & slot_ready;

  // Describe the current pixel
  wire last_col = ({1'b0, seq_col_q} == pass_cols - 1'b1);
  wire last_row = ~pass_two_rows | seq_row_q;

  assign seq_emit  = seq_advance & (seq_run | seq_start);
  assign seq_pixel = ~pass_empty;
  assign seq_last  = pass_empty | (last_col & last_row);
  assign seq_write = ~pass_empty & (~seq_head_pool | (seq_col_q[0] & seq_row_q));
  assign seq_first = ~seq_col_q[0] & ~seq_row_q;
  assign seq_col   = seq_col_q;
  assign seq_row   = seq_row_q;

  // Step through columns with the row innermost
  wire step_home = cmd_clear | (seq_emit & seq_last);
  wire step_col = seq_emit & ~seq_last & last_row;
  wire step_row = seq_emit & ~seq_last & ~last_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run   <= 1'b0;
      seq_ack   <= 1'b0;
      seq_col_q <= {COL_W{1'b0}};
      seq_row_q <= 1'b0;
    end else if (cmd_clear) begin
      seq_run   <= 1'b0;
      seq_ack   <= 1'b0;
      seq_col_q <= {COL_W{1'b0}};
      seq_row_q <= 1'b0;
    end else begin
      seq_ack <= seq_emit & seq_last;
      if (seq_emit) seq_run <= ~seq_last;
      if (step_home) begin
        seq_col_q <= {COL_W{1'b0}};
        seq_row_q <= 1'b0;
      end else if (step_col) begin
        seq_col_q <= seq_col_q + 1'b1;
        seq_row_q <= 1'b0;
      end else if (step_row) begin
        seq_row_q <= 1'b1;
      end
    end
  end

  // Duplicate the pixel select
  // Each copy drives one byte of one lane in the drain multiplexer. Every
  // copy counts from its own state, because copies loaded from one shared
  // next value are merged back into a single flop by synthesis. The row can
  // toggle because it is always low when step_row is asserted.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg [COL_W-1:0] seq_col_dup;
      reg seq_row_dup;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_col_dup <= {COL_W{1'b0}};
          seq_row_dup <= 1'b0;
        end else if (step_home) begin
          seq_col_dup <= {COL_W{1'b0}};
          seq_row_dup <= 1'b0;
        end else if (step_col) begin
          seq_col_dup <= seq_col_dup + 1'b1;
          seq_row_dup <= 1'b0;
        end else if (step_row) begin
          seq_row_dup <= ~seq_row_dup;
        end
      end

      assign seq_col_copy[copy*COL_W+:COL_W] = seq_col_dup;
      assign seq_row_copy[copy] = seq_row_dup;
    end
  endgenerate

  assign seq_busy = seq_run | seq_ack;
  assign post_drain_ack = seq_ack;
  assign post_stat_wait_slot = start_ready & ~slot_ready;

endmodule
