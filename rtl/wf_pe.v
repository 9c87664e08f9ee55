// Processing element

module wf_pe (
    clk,
    rst_n,
    cmd_clear,
    tenc_col_valid,
    tenc_col_sign,
    tenc_col_exp,
    tenc_row_valid,
    tenc_row_sign,
    tenc_row_exp,
    tenc_cyc_valid,
    arr_pe_mask,
    arr_flush_s2,
    arr_acc_s4,
    arr_last_s4,
    arr_pe_mask_s4,
    pe_clk_en,
    pe_drain_next
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST_W = 2 * NPU_HIST_BINS * NPU_HIST_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire [NPU_LANES-1:0] tenc_col_valid;
  input wire [NPU_LANES-1:0] tenc_col_sign;
  input wire [NPU_LANES*NPU_EXP_W-1:0] tenc_col_exp;
  input wire [NPU_LANES-1:0] tenc_row_valid;
  input wire [NPU_LANES-1:0] tenc_row_sign;
  input wire [NPU_LANES*NPU_EXP_W-1:0] tenc_row_exp;
  input wire tenc_cyc_valid;
  input wire arr_pe_mask;
  input wire arr_flush_s2;
  input wire arr_acc_s4;
  input wire arr_last_s4;
  input wire arr_pe_mask_s4;
  output wire pe_clk_en;
  output wire [2*NPU_ACC_W-1:0] pe_drain_next;

  wire [NPU_LANES-1:0] pe_prod_valid;
  reg [NPU_LANES-1:0] pe_valid_s1;
  reg [NPU_LANES-1:0] pe_sign_s1;
  reg [NPU_LANES*NPU_PEXP_W-1:0] pe_exp_s1;

  wire [HIST_W-1:0] hist_plane_s2;
  wire hist_any_s2;
  wire hist_close_s2;
  wire tree_valid_s3;
  wire tree_valid_s4;
  wire [NPU_ACC_W-1:0] tree_sum_s4;

  reg [NPU_ACC_W-1:0] pe_acc0;
  reg [NPU_ACC_W-1:0] pe_acc1;
  wire [NPU_ACC_W-1:0] pe_acc_sum;
  wire [NPU_ACC_W-1:0] pe_acc0_next;
  wire [NPU_ACC_W-1:0] pe_acc1_next;

  // Qualify lane products
  assign pe_prod_valid = tenc_col_valid & tenc_row_valid
      & {NPU_LANES{tenc_cyc_valid & arr_pe_mask}};

  // Register lane valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_s1 <= {NPU_LANES{1'b0}};
    end else if (cmd_clear) begin
      pe_valid_s1 <= {NPU_LANES{1'b0}};
    end else begin
      pe_valid_s1 <= pe_prod_valid;
    end
  end

  // Load product terms of valid lanes only
  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < NPU_LANES; lane = lane + 1) begin
      if (pe_prod_valid[lane]) begin
        pe_sign_s1[lane] <= tenc_col_sign[lane] ^ tenc_row_sign[lane];
        pe_exp_s1[lane*NPU_PEXP_W+:NPU_PEXP_W] <=
            {1'b0, tenc_col_exp[lane*NPU_EXP_W+:NPU_EXP_W]}
            + {1'b0, tenc_row_exp[lane*NPU_EXP_W+:NPU_EXP_W]};
      end
    end
  end

  // Count exponents over the window
  wf_hist u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_clear    (cmd_clear),
      .pe_valid_s1  (pe_valid_s1),
      .pe_sign_s1   (pe_sign_s1),
      .pe_exp_s1    (pe_exp_s1),
      .arr_flush_s2 (arr_flush_s2),
      .hist_plane_s2(hist_plane_s2),
      .hist_any_s2  (hist_any_s2)
  );

  // Pass only windows with products to the tree
  assign hist_close_s2 = arr_flush_s2 & hist_any_s2;

  wf_addtree u_addtree (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_clear    (cmd_clear),
      .hist_plane_s2(hist_plane_s2),
      .hist_close_s2(hist_close_s2),
      .tree_valid_s3(tree_valid_s3),
      .tree_valid_s4(tree_valid_s4),
      .tree_sum_s4  (tree_sum_s4)
  );

  // Add window sum into selected accumulator
  assign pe_acc_sum = (arr_acc_s4 ? pe_acc1 : pe_acc0) + tree_sum_s4;
  assign pe_acc0_next = (tree_valid_s4 & ~arr_acc_s4) ? pe_acc_sum : pe_acc0;
  assign pe_acc1_next = (tree_valid_s4 & arr_acc_s4) ? pe_acc_sum : pe_acc1;

  // Hand both sums to the drain copy
  assign pe_drain_next = {pe_acc1_next, pe_acc0_next};

  // Update accumulators, clearing them at a pass end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_acc0 <= {NPU_ACC_W{1'b0}};
      pe_acc1 <= {NPU_ACC_W{1'b0}};
    end else if (cmd_clear || arr_last_s4) begin
      pe_acc0 <= {NPU_ACC_W{1'b0}};
      pe_acc1 <= {NPU_ACC_W{1'b0}};
    end else begin
      pe_acc0 <= pe_acc0_next;
      pe_acc1 <= pe_acc1_next;
    end
  end

  // Request a clock edge whenever some register here would change. Masks are
  // folded into the lane valids, so a pass tail keeps the clock running. A PE
  // masked for a whole pass already holds cleared accumulators at its end, so
  // the clearing edge is taken only with the mask of the last step.
  assign pe_clk_en = (|pe_prod_valid) | (|pe_valid_s1) | hist_close_s2
      | tree_valid_s3 | tree_valid_s4 | (arr_last_s4 & arr_pe_mask_s4);

endmodule
