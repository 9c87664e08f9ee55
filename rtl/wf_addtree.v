// Grouped adder tree

module wf_addtree (
    clk,
    rst_n,
    cmd_clear,
    hist_plane_s2,
    hist_close_s2,
    tree_valid_s3,
    tree_valid_s4,
    tree_sum_s4
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST_SIGNS = 2;
  localparam integer HIST_SLOTS = HIST_SIGNS * NPU_HIST_BINS;
  localparam integer HIST_W = NPU_HIST_CNT_W * HIST_SLOTS;

  // Bins g, g + 8, g + 16 and g + 24 share group g. With 8-bit counts the
  // shifted entries of one group sit in disjoint bit fields.
  localparam integer TREE_GROUPS = NPU_HIST_CNT_W;
  localparam integer TREE_WORDS = HIST_SIGNS * TREE_GROUPS;
  localparam integer W = NPU_ACC_W;

  // Each inverted negative word lacks one, so the word count is added back.
  localparam [W-1:0] TREE_NEG_FIX = TREE_GROUPS;

  // Size the six carry-save levels
  localparam integer L0 = TREE_WORDS + 1;
  localparam integer L1 = (L0 / 3) * 2 + L0 % 3;
  localparam integer L2 = (L1 / 3) * 2 + L1 % 3;
  localparam integer L3 = (L2 / 3) * 2 + L2 % 3;
  localparam integer L4 = (L3 / 3) * 2 + L3 % 3;
  localparam integer L5 = (L4 / 3) * 2 + L4 % 3;
  localparam integer L6 = (L5 / 3) * 2 + L5 % 3;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire [HIST_W-1:0] hist_plane_s2;
  input wire hist_close_s2;
  output reg tree_valid_s3;
  output reg tree_valid_s4;
  output reg [W-1:0] tree_sum_s4;

  wire [TREE_WORDS*W-1:0] tree_grp_s2;
  reg [W-1:0] tree_sum_s3;
  reg [W-1:0] tree_carry_s3;

  wire [L0*W-1:0] tree_l0;
  wire [L1*W-1:0] tree_l1;
  wire [L2*W-1:0] tree_l2;
  wire [L3*W-1:0] tree_l3;
  wire [L4*W-1:0] tree_l4;
  wire [L5*W-1:0] tree_l5;
  wire [L6*W-1:0] tree_l6;

  // Select the bins of one group
  function [W-1:0] tree_group_mask;
    input integer group;
    integer exponent;
    begin
      tree_group_mask = {W{1'b0}};
      for (exponent = 0; exponent < NPU_HIST_BINS; exponent = exponent + 1) begin
        tree_group_mask[exponent] = (exponent & (TREE_GROUPS - 1)) == group;
      end
    end
  endfunction

  // Compress three words into sum and shifted carry
  function [2*W-1:0] tree_csa;
    input [3*W-1:0] words;
    reg [W-1:0] a;
    reg [W-1:0] b;
    reg [W-1:0] c;
    reg [W-2:0] carry;
    begin
      a = words[0+:W];
      b = words[W+:W];
      c = words[2*W+:W];
      carry = (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]);
      tree_csa = {carry, 1'b0, a ^ b ^ c};
    end
  endfunction

  // Build group words by concatenation. Bin e lands at bit e of its plane,
  // so plane k of a group only needs a shift by k.
  genvar sign, group;
  generate
    for (sign = 0; sign < HIST_SIGNS; sign = sign + 1) begin : g_sign
      for (group = 0; group < TREE_GROUPS; group = group + 1) begin : g_group
        reg [W-1:0] group_word;
        integer plane;

        always @(*) begin
          group_word = {W{1'b0}};
          for (plane = 0; plane < NPU_HIST_CNT_W; plane = plane + 1) begin
            group_word = group_word | ({1'b0,
                hist_plane_s2[plane*HIST_SLOTS+sign*NPU_HIST_BINS+:NPU_HIST_BINS]}
                & tree_group_mask(group)) << plane;
          end
        end

        assign tree_grp_s2[(sign*TREE_GROUPS+group)*W+:W] = group_word;
      end
    end
  endgenerate

  // Negate the negative side
  assign tree_l0 = {
    TREE_NEG_FIX, ~tree_grp_s2[TREE_GROUPS*W+:TREE_GROUPS*W], tree_grp_s2[0+:TREE_GROUPS*W]
  };

  // Reduce with 3:2 compressors
  genvar idx;
  generate
    for (idx = 0; idx < L0 / 3; idx = idx + 1) begin : g_level1
      assign tree_l1[idx*2*W+:2*W] = tree_csa(tree_l0[idx*3*W+:3*W]);
    end
    if (L0 % 3 != 0) begin : g_level1_pass
      assign tree_l1[(L0/3)*2*W+:(L0%3)*W] = tree_l0[(L0/3)*3*W+:(L0%3)*W];
    end

    for (idx = 0; idx < L1 / 3; idx = idx + 1) begin : g_level2
      assign tree_l2[idx*2*W+:2*W] = tree_csa(tree_l1[idx*3*W+:3*W]);
    end
    if (L1 % 3 != 0) begin : g_level2_pass
      assign tree_l2[(L1/3)*2*W+:(L1%3)*W] = tree_l1[(L1/3)*3*W+:(L1%3)*W];
    end

    for (idx = 0; idx < L2 / 3; idx = idx + 1) begin : g_level3
      assign tree_l3[idx*2*W+:2*W] = tree_csa(tree_l2[idx*3*W+:3*W]);
    end
    if (L2 % 3 != 0) begin : g_level3_pass
      assign tree_l3[(L2/3)*2*W+:(L2%3)*W] = tree_l2[(L2/3)*3*W+:(L2%3)*W];
    end

    for (idx = 0; idx < L3 / 3; idx = idx + 1) begin : g_level4
      assign tree_l4[idx*2*W+:2*W] = tree_csa(tree_l3[idx*3*W+:3*W]);
    end
    if (L3 % 3 != 0) begin : g_level4_pass
      assign tree_l4[(L3/3)*2*W+:(L3%3)*W] = tree_l3[(L3/3)*3*W+:(L3%3)*W];
    end

    for (idx = 0; idx < L4 / 3; idx = idx + 1) begin : g_level5
      assign tree_l5[idx*2*W+:2*W] = tree_csa(tree_l4[idx*3*W+:3*W]);
    end
    if (L4 % 3 != 0) begin : g_level5_pass
      assign tree_l5[(L4/3)*2*W+:(L4%3)*W] = tree_l4[(L4/3)*3*W+:(L4%3)*W];
    end

    for (idx = 0; idx < L5 / 3; idx = idx + 1) begin : g_level6
      assign tree_l6[idx*2*W+:2*W] = tree_csa(tree_l5[idx*3*W+:3*W]);
    end
    if (L5 % 3 != 0) begin : g_level6_pass
      assign tree_l6[(L5/3)*2*W+:(L5%3)*W] = tree_l5[(L5/3)*3*W+:(L5%3)*W];
    end
  endgenerate

  // Register carry-save pair
  always @(posedge clk) begin
    if (hist_close_s2) begin
      tree_sum_s3   <= tree_l6[0+:W];
      tree_carry_s3 <= tree_l6[W+:W];
    end
  end

  // Resolve carries
  always @(posedge clk) begin
    if (tree_valid_s3) tree_sum_s4 <= tree_sum_s3 + tree_carry_s3;
  end

  // Track valid windows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_s3 <= 1'b0;
      tree_valid_s4 <= 1'b0;
    end else if (cmd_clear) begin
      tree_valid_s3 <= 1'b0;
      tree_valid_s4 <= 1'b0;
    end else begin
      tree_valid_s3 <= hist_close_s2;
      tree_valid_s4 <= tree_valid_s3;
    end
  end

endmodule
