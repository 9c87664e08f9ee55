// Slot tokens

module wf_cmd_tok (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clr,
    input  wire [ 3:0] dma_act_fill,
    input  wire [ 3:0] post_act_fill,
    input  wire [ 3:0] opf_act_release,
    input  wire [ 3:0] dma_act_release,
    input  wire [ 1:0] dma_wgt_fill,
    input  wire [ 1:0] opf_wgt_release,
    output wire [11:0] tok_act_use,
    output wire [ 3:0] tok_act_full,
    output wire [ 1:0] tok_wgt_full
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [SPAD_TICKET_W-1:0] act_use[0:SPAD_ACT_SLOTS-1];
  reg [SPAD_ACT_SLOTS-1:0] act_full;
  reg [SPAD_WGT_SLOTS-1:0] wgt_full;

  wire [SPAD_ACT_SLOTS-1:0] act_fill = dma_act_fill | post_act_fill;
  wire [SPAD_ACT_SLOTS-1:0] act_release = opf_act_release | dma_act_release;

  // Track activation slots
  genvar slot;
  generate
    for (slot = 0; slot < SPAD_ACT_SLOTS; slot = slot + 1) begin : g_act
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_use[slot]  <= {SPAD_TICKET_W{1'b0}};
          act_full[slot] <= 1'b0;
        end else if (clr) begin
          act_use[slot]  <= {SPAD_TICKET_W{1'b0}};
          act_full[slot] <= 1'b0;
        end else begin
          if (act_release[slot]) act_use[slot] <= act_use[slot] + 1'b1;
          act_full[slot] <= (act_full[slot] & ~act_release[slot]) | act_fill[slot];
        end
      end

      assign tok_act_use[slot*SPAD_TICKET_W+:SPAD_TICKET_W] = act_use[slot];
    end
  endgenerate

  // Track weight slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wgt_full <= {SPAD_WGT_SLOTS{1'b0}};
    else if (clr) wgt_full <= {SPAD_WGT_SLOTS{1'b0}};
    else wgt_full <= (wgt_full & ~opf_wgt_release) | dma_wgt_fill;
  end

  assign tok_act_full = act_full;
  assign tok_wgt_full = wgt_full;

endmodule
