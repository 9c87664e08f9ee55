// PE array

module wf_pe_array (
    clk,
    rst_n,
    cmd_clear,
    regs_pwr_en,
    tenc_col_valid,
    tenc_col_sign,
    tenc_col_exp,
    tenc_row_valid,
    tenc_row_sign,
    tenc_row_exp,
    tenc_cyc_valid,
    tenc_cyc_acc,
    tenc_cyc_flush,
    tenc_cyc_last,
    tenc_row_mask,
    tenc_col_mask,
    arr_drain_valid,
    arr_drain_data,
    post_drain_ack
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PE_DRAIN_W = 2 * NPU_ACC_W;
  localparam integer LANE_EXP_W = NPU_LANES * NPU_EXP_W;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire regs_pwr_en;
  input wire [NPU_COL_LANES-1:0] tenc_col_valid;
  input wire [NPU_COL_LANES-1:0] tenc_col_sign;
  input wire [NPU_COL_LANES*NPU_EXP_W-1:0] tenc_col_exp;
  input wire [NPU_ROW_LANES-1:0] tenc_row_valid;
  input wire [NPU_ROW_LANES-1:0] tenc_row_sign;
  input wire [NPU_ROW_LANES*NPU_EXP_W-1:0] tenc_row_exp;
  input wire tenc_cyc_valid;
  input wire tenc_cyc_acc;
  input wire tenc_cyc_flush;
  input wire tenc_cyc_last;
  input wire [NPU_ROWS-1:0] tenc_row_mask;
  input wire [NPU_COLS-1:0] tenc_col_mask;
  output reg arr_drain_valid;
  output reg [NPU_DRAIN_W-1:0] arr_drain_data;
  input wire post_drain_ack;

  reg arr_flush_s1;
  reg arr_flush_s2;
  reg arr_last_s1;
  reg arr_last_s2;
  reg arr_last_s3;
  reg arr_last_s4;
  reg arr_acc_s1;
  reg arr_acc_s2;
  reg arr_acc_s3;
  reg arr_acc_s4;
  reg [NPU_ROWS-1:0] arr_row_mask_s1;
  reg [NPU_ROWS-1:0] arr_row_mask_s2;
  reg [NPU_ROWS-1:0] arr_row_mask_s3;
  reg [NPU_ROWS-1:0] arr_row_mask_s4;
  reg [NPU_COLS-1:0] arr_col_mask_s1;
  reg [NPU_COLS-1:0] arr_col_mask_s2;
  reg [NPU_COLS-1:0] arr_col_mask_s3;
  reg [NPU_COLS-1:0] arr_col_mask_s4;
  wire arr_copy;

  wire [NPU_DRAIN_W-1:0] pe_drain_next;

  // Delay window controls to their stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_flush_s1 <= 1'b0;
      arr_flush_s2 <= 1'b0;
      arr_last_s1  <= 1'b0;
      arr_last_s2  <= 1'b0;
      arr_last_s3  <= 1'b0;
      arr_last_s4  <= 1'b0;
    end else if (cmd_clear) begin
      arr_flush_s1 <= 1'b0;
      arr_flush_s2 <= 1'b0;
      arr_last_s1  <= 1'b0;
      arr_last_s2  <= 1'b0;
      arr_last_s3  <= 1'b0;
      arr_last_s4  <= 1'b0;
    end else begin
      arr_flush_s1 <= tenc_cyc_valid & tenc_cyc_flush;
      arr_flush_s2 <= arr_flush_s1;
      arr_last_s1  <= tenc_cyc_valid & tenc_cyc_last;
      arr_last_s2  <= arr_last_s1;
      arr_last_s3  <= arr_last_s2;
      arr_last_s4  <= arr_last_s3;
    end
  end

  // Delay accumulator select
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_acc_s1 <= 1'b0;
      arr_acc_s2 <= 1'b0;
      arr_acc_s3 <= 1'b0;
      arr_acc_s4 <= 1'b0;
    end else begin
      arr_acc_s1 <= tenc_cyc_acc;
      arr_acc_s2 <= arr_acc_s1;
      arr_acc_s3 <= arr_acc_s2;
      arr_acc_s4 <= arr_acc_s3;
    end
  end

  // Delay masks with the data of their step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_row_mask_s1 <= {NPU_ROWS{1'b0}};
      arr_row_mask_s2 <= {NPU_ROWS{1'b0}};
      arr_row_mask_s3 <= {NPU_ROWS{1'b0}};
      arr_row_mask_s4 <= {NPU_ROWS{1'b0}};
      arr_col_mask_s1 <= {NPU_COLS{1'b0}};
      arr_col_mask_s2 <= {NPU_COLS{1'b0}};
      arr_col_mask_s3 <= {NPU_COLS{1'b0}};
      arr_col_mask_s4 <= {NPU_COLS{1'b0}};
    end else begin
      arr_row_mask_s1 <= tenc_row_mask;
      arr_row_mask_s2 <= arr_row_mask_s1;
      arr_row_mask_s3 <= arr_row_mask_s2;
      arr_row_mask_s4 <= arr_row_mask_s3;
      arr_col_mask_s1 <= tenc_col_mask;
      arr_col_mask_s2 <= arr_col_mask_s1;
      arr_col_mask_s3 <= arr_col_mask_s2;
      arr_col_mask_s4 <= arr_col_mask_s3;
    end
  end

  // Build the grid with one clock gate per PE
  genvar row, col;
  generate
    for (row = 0; row < NPU_ROWS; row = row + 1) begin : g_row
      for (col = 0; col < NPU_COLS; col = col + 1) begin : g_col
        localparam integer PE = row * NPU_COLS + col;
        localparam integer COL_LANE = col * NPU_LANES;
        localparam integer ROW_LANE = row * NPU_LANES;

        wire arr_pe_mask;
        wire arr_pe_mask_s4;
        wire pe_clk_en;
        wire pe_gate_en;
        wire pe_clk;

        assign arr_pe_mask = tenc_row_mask[row] & tenc_col_mask[col];
        assign arr_pe_mask_s4 = arr_row_mask_s4[row] & arr_col_mask_s4[col];

        // Keep the clock free while power control is off or on a clear
        assign pe_gate_en = ~regs_pwr_en | cmd_clear | pe_clk_en;

        wf_clk_gate u_clk_gate (
            .clk    (clk),
            .en     (pe_gate_en),
            .test_en(1'b0),
            .gclk   (pe_clk)
        );

        wf_pe u_pe (
            .clk           (pe_clk),
            .rst_n         (rst_n),
            .cmd_clear     (cmd_clear),
            .tenc_col_valid(tenc_col_valid[COL_LANE+:NPU_LANES]),
            .tenc_col_sign (tenc_col_sign[COL_LANE+:NPU_LANES]),
            .tenc_col_exp  (tenc_col_exp[col*LANE_EXP_W+:LANE_EXP_W]),
            .tenc_row_valid(tenc_row_valid[ROW_LANE+:NPU_LANES]),
            .tenc_row_sign (tenc_row_sign[ROW_LANE+:NPU_LANES]),
            .tenc_row_exp  (tenc_row_exp[row*LANE_EXP_W+:LANE_EXP_W]),
            .tenc_cyc_valid(tenc_cyc_valid),
            .arr_pe_mask   (arr_pe_mask),
            .arr_flush_s2  (arr_flush_s2),
            .arr_acc_s4    (arr_acc_s4),
            .arr_last_s4   (arr_last_s4),
            .arr_pe_mask_s4(arr_pe_mask_s4),
            .pe_clk_en     (pe_clk_en),
            .pe_drain_next (pe_drain_next[PE*PE_DRAIN_W+:PE_DRAIN_W])
        );
      end
    end
  endgenerate

  // Copy accumulators at a pass end
  assign arr_copy = arr_last_s4 & ~cmd_clear;

  // Drain registers sit on the free clock because the post-processor reads
  // them while the PE clocks may be stopped.
  always @(posedge clk) begin
    if (arr_copy) arr_drain_data <= pe_drain_next;
  end

  // Hold drain valid until acknowledged
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_drain_valid <= 1'b0;
    end else if (cmd_clear) begin
      arr_drain_valid <= 1'b0;
    end else if (arr_copy) begin
      arr_drain_valid <= 1'b1;
    end else if (post_drain_ack) begin
      arr_drain_valid <= 1'b0;
    end
  end

endmodule
