// Landed and stored-ready row counts of the activation slots

module wf_cmd_rows (
    clk,
    rst_n,
    clr,
    dma_act_row,
    post_act_rows,
    opf_act_release,
    dma_act_release,
    tok_act_rows,
    tok_out_rows
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire [SPAD_ACT_SLOTS-1:0] dma_act_row;
  input wire [SPAD_ACT_SLOTS*POST_ROWS_W-1:0] post_act_rows;
  input wire [SPAD_ACT_SLOTS-1:0] opf_act_release;
  input wire [SPAD_ACT_SLOTS-1:0] dma_act_release;
  output wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_act_rows;
  output wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;

  reg [SPAD_ROWS_W-1:0] rows_count[0:SPAD_ACT_SLOTS-1];
  reg [SPAD_ROWS_W-1:0] rows_stored[0:SPAD_ACT_SLOTS-1];

  integer slot;

  // Count rows until the consumer releases the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SPAD_ACT_SLOTS; slot = slot + 1) begin
        rows_count[slot]  <= {SPAD_ROWS_W{1'b0}};
        rows_stored[slot] <= {SPAD_ROWS_W{1'b0}};
      end
    end else if (clr) begin
      for (slot = 0; slot < SPAD_ACT_SLOTS; slot = slot + 1) begin
        rows_count[slot]  <= {SPAD_ROWS_W{1'b0}};
        rows_stored[slot] <= {SPAD_ROWS_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SPAD_ACT_SLOTS; slot = slot + 1) begin
        if (opf_act_release[slot] || dma_act_release[slot]) begin
          rows_count[slot]  <= {SPAD_ROWS_W{1'b0}};
          rows_stored[slot] <= {SPAD_ROWS_W{1'b0}};
        end else begin
          if (dma_act_row[slot]) rows_count[slot] <= rows_count[slot] + 1'b1;
          rows_stored[slot] <= rows_stored[slot] +
              {{(SPAD_ROWS_W - POST_ROWS_W) {1'b0}}, post_act_rows[slot*POST_ROWS_W+:POST_ROWS_W]};
        end
      end
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < SPAD_ACT_SLOTS; gs = gs + 1) begin : gen_rows
      assign tok_act_rows[gs*SPAD_ROWS_W+:SPAD_ROWS_W] = rows_count[gs];
      assign tok_out_rows[gs*SPAD_ROWS_W+:SPAD_ROWS_W] = rows_stored[gs];
    end
  endgenerate

endmodule
