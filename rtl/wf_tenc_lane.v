// Term encoder lane

module wf_tenc_lane (
    clk,
    rst_n,
    cmd_clear,
    lane_start_next,
    lane_continue_next,
    lane_act_max,
    lane_wgt_max,
    lane_col_pos,
    lane_col_neg,
    lane_row_pos,
    lane_row_neg,
    lane_col_valid,
    lane_col_sign,
    lane_col_exp,
    lane_row_valid,
    lane_row_sign,
    lane_row_exp
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_CNT_W = NPU_EXP_W;
  localparam [LANE_CNT_W-1:0] LANE_ONE = {{(LANE_CNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire lane_start_next;
  input wire lane_continue_next;
  input wire [LANE_CNT_W-1:0] lane_act_max;
  input wire [LANE_CNT_W-1:0] lane_wgt_max;
  input wire [NPU_COLS*NPU_OPD_W-1:0] lane_col_pos;
  input wire [NPU_COLS*NPU_OPD_W-1:0] lane_col_neg;
  input wire [NPU_ROWS*NPU_OPD_W-1:0] lane_row_pos;
  input wire [NPU_ROWS*NPU_OPD_W-1:0] lane_row_neg;
  output wire [NPU_COLS-1:0] lane_col_valid;
  output wire [NPU_COLS-1:0] lane_col_sign;
  output wire [NPU_COLS*NPU_EXP_W-1:0] lane_col_exp;
  output wire [NPU_ROWS-1:0] lane_row_valid;
  output wire [NPU_ROWS-1:0] lane_row_sign;
  output wire [NPU_ROWS*NPU_EXP_W-1:0] lane_row_exp;

  reg                   lane_load;
  reg                   lane_period;
  reg                   lane_tick;
  reg                   lane_stop;
  reg  [LANE_CNT_W-1:0] lane_width;
  reg  [LANE_CNT_W-1:0] lane_phase;
  reg  [LANE_CNT_W-1:0] lane_periods;
  reg  [LANE_CNT_W-1:0] lane_width_next;
  reg  [LANE_CNT_W-1:0] lane_phase_next;
  reg  [LANE_CNT_W-1:0] lane_periods_next;
  wire                  lane_go;
  wire                  lane_period_end;
  genvar opd;

  // A lane with no activation or no weight term stays idle for the step
  assign lane_go = (lane_act_max != {LANE_CNT_W{1'b0}}) && (lane_wgt_max != {LANE_CNT_W{1'b0}});

  // Advance the period counters
  always @(*) begin
    lane_width_next   = lane_width;
    lane_phase_next   = lane_phase;
    lane_periods_next = lane_periods;
    if (cmd_clear) begin
      lane_periods_next = {LANE_CNT_W{1'b0}};
    end else if (lane_load) begin
      lane_width_next   = lane_wgt_max;
      lane_phase_next   = {LANE_CNT_W{1'b0}};
      lane_periods_next = lane_act_max;
    end else if (lane_period) begin
      lane_phase_next   = {LANE_CNT_W{1'b0}};
      lane_periods_next = lane_periods - 1'b1;
    end else if (lane_stop) begin
      lane_phase_next   = {LANE_CNT_W{1'b0}};
      lane_periods_next = {LANE_CNT_W{1'b0}};
    end else if (lane_tick) begin
      lane_phase_next = lane_phase + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_width   <= {LANE_CNT_W{1'b0}};
      lane_phase   <= {LANE_CNT_W{1'b0}};
      lane_periods <= {LANE_CNT_W{1'b0}};
    end else begin
      lane_width   <= lane_width_next;
      lane_phase   <= lane_phase_next;
      lane_periods <= lane_periods_next;
    end
  end

  // Register the serializer controls one cycle ahead from the next counter state.
  // Each lane keeps its own load flop, qualified by its own go, so that synthesis
  // cannot merge the sixteen copies of the start decision back into one.
  assign lane_period_end = (lane_periods_next != {LANE_CNT_W{1'b0}}) &&
      (lane_phase_next == lane_width_next - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_load   <= 1'b0;
      lane_period <= 1'b0;
      lane_tick   <= 1'b0;
      lane_stop   <= 1'b1;
    end else begin
      lane_load <= lane_start_next && lane_go;
      lane_period <= lane_continue_next && lane_period_end && (lane_periods_next != LANE_ONE);
      lane_tick <= lane_continue_next && (lane_periods_next != {LANE_CNT_W{1'b0}}) &&
          !lane_period_end;
      lane_stop <= !lane_continue_next || (lane_period_end && (lane_periods_next == LANE_ONE));
    end
  end

  // Serialize the columns and rows of the lane
  generate
    for (opd = 0; opd < NPU_COLS; opd = opd + 1) begin : g_col
      wf_tenc_ser #(
          .REPEAT(0)
      ) u_ser (
          .clk       (clk),
          .rst_n     (rst_n),
          .ser_clear (cmd_clear),
          .ser_load  (lane_load),
          .ser_period(lane_period),
          .ser_tick  (lane_tick),
          .ser_stop  (lane_stop),
          .ser_pos   (lane_col_pos[opd*NPU_OPD_W+:NPU_OPD_W]),
          .ser_neg   (lane_col_neg[opd*NPU_OPD_W+:NPU_OPD_W]),
          .ser_valid (lane_col_valid[opd]),
          .ser_sign  (lane_col_sign[opd]),
          .ser_exp   (lane_col_exp[opd*NPU_EXP_W+:NPU_EXP_W])
      );
    end
    for (opd = 0; opd < NPU_ROWS; opd = opd + 1) begin : g_row
      wf_tenc_ser #(
          .REPEAT(1)
      ) u_ser (
          .clk       (clk),
          .rst_n     (rst_n),
          .ser_clear (cmd_clear),
          .ser_load  (lane_load),
          .ser_period(lane_period),
          .ser_tick  (lane_tick),
          .ser_stop  (lane_stop),
          .ser_pos   (lane_row_pos[opd*NPU_OPD_W+:NPU_OPD_W]),
          .ser_neg   (lane_row_neg[opd*NPU_OPD_W+:NPU_OPD_W]),
          .ser_valid (lane_row_valid[opd]),
          .ser_sign  (lane_row_sign[opd]),
          .ser_exp   (lane_row_exp[opd*NPU_EXP_W+:NPU_EXP_W])
      );
    end
  endgenerate

endmodule
