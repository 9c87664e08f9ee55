// Term serializer proof harness

module wf_tenc_ser_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        load_req,
    input wire [15:0] col_pos,
    input wire [15:0] col_neg,
    input wire [15:0] row_pos,
    input wire [15:0] row_neg,
    input wire [ 3:0] act_max,
    input wire [ 3:0] wgt_max,
    input wire [ 6:0] step_len
);

  // Largest term count, step length and digit position tried
  localparam [3:0] TERMS_MAX = 4'd3;
  localparam [6:0] LEN_MAX = 7'd10;
  localparam [15:0] DIGITS_USED = 16'hffff;

  reg         step;
  reg   [6:0] step_left;
  reg   [3:0] lane_width;
  reg   [3:0] lane_phase;
  reg   [3:0] lane_periods;
  logic       lane_period;
  logic       lane_tick;
  logic       lane_stop;

  wire        col_valid;
  wire        col_sign;
  wire  [3:0] col_exp;
  wire        row_valid;
  wire        row_sign;
  wire  [3:0] row_exp;

  // Start in reset
  reg         formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  always @(*) if (formal_init) assume (!rst_n);

  // Keep operands in non-adjacent form, and counts small and consistent with the lane maxima
  always @(*) begin
    assume (((col_pos | col_neg | row_pos | row_neg) & ~DIGITS_USED) == 16'd0);
    assume ((col_pos & col_neg) == 16'd0);
    assume ((row_pos & row_neg) == 16'd0);
    assume (((col_pos | col_neg) & ((col_pos | col_neg) >> 1)) == 16'd0);
    assume (((row_pos | row_neg) & ((row_pos | row_neg) >> 1)) == 16'd0);
    assume ($countones(col_pos | col_neg) <= act_max);
    assume ($countones(row_pos | row_neg) <= wgt_max);
    assume (act_max <= TERMS_MAX && wgt_max <= TERMS_MAX);
    assume (step_len >= {3'd0, act_max} * {3'd0, wgt_max} && step_len != 7'd0 && step_len <= LEN_MAX);
  end

  // Drive the lane controls as the term encoder does
  wire engine_free = !step || step_left == 7'd0;
  wire step_load = load_req && engine_free;
  wire step_continue = step && step_left != 7'd0;
  wire lane_go = act_max != 4'd0 && wgt_max != 4'd0;

  always @(*) begin
    lane_period = 1'b0;
    lane_tick   = 1'b0;
    lane_stop   = !step_continue;
    if (step_continue && lane_periods != 4'd0) begin
      if (lane_phase == lane_width - 1'b1) begin
        if (lane_periods == 4'd1) lane_stop = 1'b1;
        else lane_period = 1'b1;
      end else begin
        lane_tick = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step         <= 1'b0;
      step_left    <= 7'd0;
      lane_width   <= 4'd0;
      lane_phase   <= 4'd0;
      lane_periods <= 4'd0;
    end else begin
      step <= step_load || step_continue;
      if (step_load) step_left <= step_len - 1'b1;
      else if (step_continue) step_left <= step_left - 1'b1;
      if (step_load) begin
        lane_width   <= wgt_max;
        lane_phase   <= 4'd0;
        lane_periods <= lane_go ? act_max : 4'd0;
      end else if (lane_period) begin
        lane_phase   <= 4'd0;
        lane_periods <= lane_periods - 1'b1;
      end else if (lane_stop) begin
        lane_phase   <= 4'd0;
        lane_periods <= 4'd0;
      end else if (lane_tick) begin
        lane_phase <= lane_phase + 1'b1;
      end
    end
  end

  wf_tenc_ser #(
      .REPEAT(0)
  ) u_col (
      .clk       (clk),
      .rst_n     (rst_n),
      .ser_clear (1'b0),
      .ser_load  (step_load && lane_go),
      .ser_period(lane_period),
      .ser_tick  (lane_tick),
      .ser_stop  (lane_stop),
      .ser_pos   (col_pos),
      .ser_neg   (col_neg),
      .ser_valid (col_valid),
      .ser_sign  (col_sign),
      .ser_exp   (col_exp)
  );

  wf_tenc_ser #(
      .REPEAT(1)
  ) u_row (
      .clk       (clk),
      .rst_n     (rst_n),
      .ser_clear (1'b0),
      .ser_load  (step_load && lane_go),
      .ser_period(lane_period),
      .ser_tick  (lane_tick),
      .ser_stop  (lane_stop),
      .ser_pos   (row_pos),
      .ser_neg   (row_neg),
      .ser_valid (row_valid),
      .ser_sign  (row_sign),
      .ser_exp   (row_exp)
  );

  wf_tenc_ser_props u_props (
      .clk      (clk),
      .rst_n    (rst_n),
      .step_load(step_load),
      .col_pos  (col_pos),
      .col_neg  (col_neg),
      .row_pos  (row_pos),
      .row_neg  (row_neg),
      .act_max  (act_max),
      .wgt_max  (wgt_max),
      .col_valid(col_valid),
      .col_sign (col_sign),
      .col_exp  (col_exp),
      .row_valid(row_valid),
      .row_sign (row_sign),
      .row_exp  (row_exp)
  );

endmodule
