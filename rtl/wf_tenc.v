// Term encoder

module wf_tenc (
    clk,
    rst_n,
    cmd_clear,
    cmd_clear_lane,
    opf_set_valid,
    tenc_set_ready,
    opf_set_act,
    opf_set_wgt,
    opf_set_wgt_reuse,
    opf_set_lmin,
    opf_set_acc,
    opf_set_first,
    opf_set_last,
    opf_set_row_mask,
    opf_set_col_mask,
    opf_set_tag,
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
    post_drain_ack,
    tenc_stat_step,
    tenc_stat_start,
    tenc_stat_pairs,
    tenc_stat_tag,
    tenc_stat_wait_drain
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Term counts reach 8, lane sums of 8 counts reach 64
  localparam integer TENC_CNT_W = NPU_EXP_W;
  localparam integer TENC_SUM_W = NPU_LEN_W;
  localparam integer TENC_SPAN = (NPU_ROWS > NPU_COLS) ? NPU_ROWS : NPU_COLS;
  localparam integer TENC_WIN_W = $clog2(NPU_HIST_WINDOW);
  localparam integer TENC_CREDIT_W = 2;
  localparam integer TENC_AGE_W = 2;
  localparam [TENC_AGE_W-1:0] TENC_SCHED_DONE = 2'd3;
  localparam [TENC_AGE_W-1:0] TENC_SCHED_NEAR = 2'd2;
  localparam [NPU_LEN_W-1:0] TENC_LEFT_ONE = 7'd1;
  // The window counter wraps by itself because NPU_HIST_WINDOW is a power of two
  localparam [TENC_WIN_W-1:0] TENC_WIN_LAST = {TENC_WIN_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire [NPU_LANES-1:0] cmd_clear_lane;
  input wire opf_set_valid;
  output wire tenc_set_ready;
  input wire [NPU_COL_OPD_W-1:0] opf_set_act;
  input wire [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  input wire opf_set_wgt_reuse;
  input wire [NPU_LEN_W-1:0] opf_set_lmin;
  input wire opf_set_acc;
  input wire opf_set_first;
  input wire opf_set_last;
  input wire [NPU_ROWS-1:0] opf_set_row_mask;
  input wire [NPU_COLS-1:0] opf_set_col_mask;
  input wire [NPU_TAG_W-1:0] opf_set_tag;
  output wire [NPU_COL_LANES-1:0] tenc_col_valid;
  output wire [NPU_COL_LANES-1:0] tenc_col_sign;
  output wire [NPU_COL_LANES*NPU_EXP_W-1:0] tenc_col_exp;
  output wire [NPU_ROW_LANES-1:0] tenc_row_valid;
  output wire [NPU_ROW_LANES-1:0] tenc_row_sign;
  output wire [NPU_ROW_LANES*NPU_EXP_W-1:0] tenc_row_exp;
  output wire tenc_cyc_valid;
  output reg tenc_cyc_acc;
  output reg tenc_cyc_flush;
  output reg tenc_cyc_last;
  output reg [NPU_ROWS-1:0] tenc_row_mask;
  output reg [NPU_COLS-1:0] tenc_col_mask;
  input wire post_drain_ack;
  output wire tenc_stat_step;
  output reg tenc_stat_start;
  output reg [NPU_PAIRS_W-1:0] tenc_stat_pairs;
  output reg [NPU_TAG_W-1:0] tenc_stat_tag;
  output reg tenc_stat_wait_drain;

  // Operand set
  reg                                    tenc_valid_s1;
  reg     [              TENC_AGE_W-1:0] tenc_age_s1;
  reg     [           NPU_COL_OPD_W-1:0] tenc_act_s1;
  reg     [           NPU_ROW_OPD_W-1:0] tenc_wgt_s1;
  reg     [               NPU_LEN_W-1:0] tenc_lmin_s1;
  reg                                    tenc_acc_s1;
  reg                                    tenc_first_s1;
  reg                                    tenc_last_s1;
  reg     [                NPU_ROWS-1:0] tenc_row_mask_s1;
  reg     [                NPU_COLS-1:0] tenc_col_mask_s1;
  reg     [               NPU_TAG_W-1:0] tenc_tag_s1;
  wire    [           NPU_COL_OPD_W-1:0] tenc_act_pos;
  wire    [           NPU_COL_OPD_W-1:0] tenc_act_neg;
  wire    [           NPU_ROW_OPD_W-1:0] tenc_wgt_pos;
  wire    [           NPU_ROW_OPD_W-1:0] tenc_wgt_neg;

  // Schedule
  reg     [    NPU_LANES*TENC_CNT_W-1:0] tenc_act_max_s2;
  reg     [    NPU_LANES*TENC_CNT_W-1:0] tenc_wgt_max_s2;
  reg     [    NPU_LANES*TENC_SUM_W-1:0] tenc_act_sum_s2;
  reg     [    NPU_LANES*TENC_SUM_W-1:0] tenc_wgt_sum_s2;
  reg     [     NPU_LANES*NPU_LEN_W-1:0] tenc_len_s3;
  reg     [   NPU_LANES*NPU_PAIRS_W-1:0] tenc_pairs_s3;
  reg     [               NPU_LEN_W-1:0] tenc_len_s4;
  reg     [             NPU_PAIRS_W-1:0] tenc_pairs_s4;
  reg     [    NPU_LANES*TENC_CNT_W-1:0] tenc_act_max;
  reg     [    NPU_LANES*TENC_CNT_W-1:0] tenc_wgt_max;
  reg     [    NPU_LANES*TENC_SUM_W-1:0] tenc_act_sum;
  reg     [    NPU_LANES*TENC_SUM_W-1:0] tenc_wgt_sum;
  reg     [    TENC_SPAN*TENC_CNT_W-1:0] tenc_act_lane;
  reg     [    TENC_SPAN*TENC_CNT_W-1:0] tenc_wgt_lane;
  wire    [               NPU_LEN_W-1:0] tenc_len;
  wire    [NPU_COL_LANES*TENC_CNT_W-1:0] tenc_act_count;
  wire    [NPU_ROW_LANES*TENC_CNT_W-1:0] tenc_wgt_count;

  // Step control
  reg                                    tenc_start_due;
  reg                                    tenc_step;
  reg     [               NPU_LEN_W-1:0] tenc_left;
  reg     [              TENC_WIN_W-1:0] tenc_window;
  reg                                    tenc_pass_end;
  reg     [           TENC_CREDIT_W-1:0] tenc_credit;
  wire                                   tenc_accept;
  wire                                   tenc_take;
  wire                                   tenc_sched_done;
  wire                                   tenc_engine_free;
  wire                                   tenc_start;
  wire                                   tenc_continue;
  wire                                   tenc_sched_next;
  wire                                   tenc_free_next;
  wire    [           TENC_CREDIT_W-1:0] tenc_earlier_next;
  wire                                   tenc_credit_next;
  wire                                   tenc_start_next;
  wire                                   tenc_continue_next;
  wire    [               NPU_LEN_W-1:0] tenc_left_next;
  wire    [              TENC_WIN_W-1:0] tenc_window_next;
  integer                                lane;
  integer                                pos;
  genvar opd;
  genvar ln;
  genvar slot;

  // Count nonzero digits by pairs, because a NAF never has two adjacent digits
  function automatic [TENC_CNT_W-1:0] term_count;
    input [NPU_OPD_W-1:0] digits;
    reg [NPU_OPD_W/2-1:0] present;
    reg [NPU_OPD_W/2-1:0] pairs;
    reg [NPU_OPD_W*3/8-1:0] quads;
    integer item;
    begin
      for (item = 0; item < NPU_OPD_W / 2; item = item + 1)
      present[item] = digits[item*2] | digits[item*2+1];
      for (item = 0; item < NPU_OPD_W / 4; item = item + 1)
      pairs[item*2+:2] = {1'b0, present[item*2]} + {1'b0, present[item*2+1]};
      for (item = 0; item < NPU_OPD_W / 8; item = item + 1)
      quads[item*3+:3] = {1'b0, pairs[item*4+:2]} + {1'b0, pairs[item*4+2+:2]};
      term_count = {1'b0, quads[2:0]} + {1'b0, quads[5:3]};
    end
  endfunction

  // Largest of the counts across one lane, as a tree
  function automatic [TENC_CNT_W-1:0] lane_max;
    input [TENC_SPAN*TENC_CNT_W-1:0] counts;
    reg [TENC_SPAN*TENC_CNT_W-1:0] work;
    integer stride;
    integer item;
    begin
      work = counts;
      for (stride = 1; stride < TENC_SPAN; stride = stride * 2) begin
        for (item = 0; item + stride < TENC_SPAN; item = item + 2 * stride) begin
          if (work[(item+stride)*TENC_CNT_W+:TENC_CNT_W] > work[item*TENC_CNT_W+:TENC_CNT_W])
            work[item*TENC_CNT_W+:TENC_CNT_W] = work[(item+stride)*TENC_CNT_W+:TENC_CNT_W];
        end
      end
      lane_max = work[TENC_CNT_W-1:0];
    end
  endfunction

  // Total of the counts across one lane, as a tree
  function automatic [TENC_SUM_W-1:0] lane_sum;
    input [TENC_SPAN*TENC_CNT_W-1:0] counts;
    reg [TENC_SPAN*TENC_SUM_W-1:0] work;
    integer stride;
    integer item;
    begin
      for (item = 0; item < TENC_SPAN; item = item + 1)
      work[item*TENC_SUM_W+:TENC_SUM_W] = {
        {(TENC_SUM_W - TENC_CNT_W) {1'b0}}, counts[item*TENC_CNT_W+:TENC_CNT_W]
      };
      for (stride = 1; stride < TENC_SPAN; stride = stride * 2) begin
        for (item = 0; item + stride < TENC_SPAN; item = item + 2 * stride) begin
          work[item*TENC_SUM_W+:TENC_SUM_W] = work[item*TENC_SUM_W+:TENC_SUM_W] +
              work[(item+stride)*TENC_SUM_W+:TENC_SUM_W];
        end
      end
      lane_sum = work[TENC_SUM_W-1:0];
    end
  endfunction

  // Longest lane product, as a tree
  function automatic [NPU_LEN_W-1:0] step_max;
    input [NPU_LANES*NPU_LEN_W-1:0] lengths;
    reg [NPU_LANES*NPU_LEN_W-1:0] work;
    integer stride;
    integer item;
    begin
      work = lengths;
      for (stride = 1; stride < NPU_LANES; stride = stride * 2) begin
        for (item = 0; item + stride < NPU_LANES; item = item + 2 * stride) begin
          if (work[(item+stride)*NPU_LEN_W+:NPU_LEN_W] > work[item*NPU_LEN_W+:NPU_LEN_W])
            work[item*NPU_LEN_W+:NPU_LEN_W] = work[(item+stride)*NPU_LEN_W+:NPU_LEN_W];
        end
      end
      step_max = work[NPU_LEN_W-1:0];
    end
  endfunction

  // Total of the lane pair counts, as a tree
  function automatic [NPU_PAIRS_W-1:0] step_sum;
    input [NPU_LANES*NPU_PAIRS_W-1:0] pairs;
    reg [NPU_LANES*NPU_PAIRS_W-1:0] work;
    integer stride;
    integer item;
    begin
      work = pairs;
      for (stride = 1; stride < NPU_LANES; stride = stride * 2) begin
        for (item = 0; item + stride < NPU_LANES; item = item + 2 * stride) begin
          work[item*NPU_PAIRS_W+:NPU_PAIRS_W] = work[item*NPU_PAIRS_W+:NPU_PAIRS_W] +
              work[(item+stride)*NPU_PAIRS_W+:NPU_PAIRS_W];
        end
      end
      step_sum = work[NPU_PAIRS_W-1:0];
    end
  endfunction

  // Accept a set when stage 1 is empty or leaves this cycle
  assign tenc_set_ready = !cmd_clear && (!tenc_valid_s1 || tenc_start_due);
  assign tenc_accept = opf_set_valid && tenc_set_ready;

  // Hold the operands as sent, keeping the weights in place for a reused set.
  // The payload enable leaves out the clear, which only has to empty stage 1,
  // so that the clear input does not reach the 4,096 operand flops.
  assign tenc_take = opf_set_valid && (!tenc_valid_s1 || tenc_start_due);

  always @(posedge clk) begin
    if (tenc_take) begin
      tenc_act_s1      <= opf_set_act;
      tenc_lmin_s1     <= opf_set_lmin;
      tenc_acc_s1      <= opf_set_acc;
      tenc_first_s1    <= opf_set_first;
      tenc_last_s1     <= opf_set_last;
      tenc_row_mask_s1 <= opf_set_row_mask;
      tenc_col_mask_s1 <= opf_set_col_mask;
      tenc_tag_s1      <= opf_set_tag;
    end
    if (tenc_take && !opf_set_wgt_reuse) tenc_wgt_s1 <= opf_set_wgt;
  end

  // Track stage 1 and the age of its schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenc_valid_s1 <= 1'b0;
      tenc_age_s1   <= {TENC_AGE_W{1'b0}};
    end else if (cmd_clear) begin
      tenc_valid_s1 <= 1'b0;
      tenc_age_s1   <= {TENC_AGE_W{1'b0}};
    end else if (tenc_accept) begin
      tenc_valid_s1 <= 1'b1;
      tenc_age_s1   <= {TENC_AGE_W{1'b0}};
    end else begin
      if (tenc_start) tenc_valid_s1 <= 1'b0;
      if (tenc_age_s1 != TENC_SCHED_DONE) tenc_age_s1 <= tenc_age_s1 + 1'b1;
    end
  end

  assign tenc_sched_done = tenc_valid_s1 && (tenc_age_s1 == TENC_SCHED_DONE);

  // Recode every operand of the held set
  generate
    for (opd = 0; opd < NPU_COL_LANES; opd = opd + 1) begin : g_act_naf
      wf_tenc_naf u_naf (
          .naf_operand(tenc_act_s1[opd*NPU_OPD_W+:NPU_OPD_W]),
          .naf_pos    (tenc_act_pos[opd*NPU_OPD_W+:NPU_OPD_W]),
          .naf_neg    (tenc_act_neg[opd*NPU_OPD_W+:NPU_OPD_W])
      );
    end
    for (opd = 0; opd < NPU_ROW_LANES; opd = opd + 1) begin : g_wgt_naf
      wf_tenc_naf u_naf (
          .naf_operand(tenc_wgt_s1[opd*NPU_OPD_W+:NPU_OPD_W]),
          .naf_pos    (tenc_wgt_pos[opd*NPU_OPD_W+:NPU_OPD_W]),
          .naf_neg    (tenc_wgt_neg[opd*NPU_OPD_W+:NPU_OPD_W])
      );
    end
  endgenerate

  // Count the terms of every recoded operand
  generate
    for (opd = 0; opd < NPU_COL_LANES; opd = opd + 1) begin : g_act_count
      assign tenc_act_count[opd*TENC_CNT_W+:TENC_CNT_W] = term_count(
          tenc_act_pos[opd*NPU_OPD_W+:NPU_OPD_W] | tenc_act_neg[opd*NPU_OPD_W+:NPU_OPD_W]
      );
    end
    for (opd = 0; opd < NPU_ROW_LANES; opd = opd + 1) begin : g_wgt_count
      assign tenc_wgt_count[opd*TENC_CNT_W+:TENC_CNT_W] = term_count(
          tenc_wgt_pos[opd*NPU_OPD_W+:NPU_OPD_W] | tenc_wgt_neg[opd*NPU_OPD_W+:NPU_OPD_W]
      );
    end
  endgenerate

  // Take the largest and the total count of each lane
  always @(*) begin
    for (lane = 0; lane < NPU_LANES; lane = lane + 1) begin
      tenc_act_lane = {(TENC_SPAN * TENC_CNT_W) {1'b0}};
      tenc_wgt_lane = {(TENC_SPAN * TENC_CNT_W) {1'b0}};
      for (pos = 0; pos < NPU_COLS; pos = pos + 1) begin
        tenc_act_lane[pos*TENC_CNT_W+:TENC_CNT_W] =
            tenc_act_count[(pos*NPU_LANES+lane)*TENC_CNT_W+:TENC_CNT_W];
      end
      for (pos = 0; pos < NPU_ROWS; pos = pos + 1) begin
        tenc_wgt_lane[pos*TENC_CNT_W+:TENC_CNT_W] =
            tenc_wgt_count[(pos*NPU_LANES+lane)*TENC_CNT_W+:TENC_CNT_W];
      end
      tenc_act_max[lane*TENC_CNT_W+:TENC_CNT_W] = lane_max(tenc_act_lane);
      tenc_wgt_max[lane*TENC_CNT_W+:TENC_CNT_W] = lane_max(tenc_wgt_lane);
      tenc_act_sum[lane*TENC_SUM_W+:TENC_SUM_W] = lane_sum(tenc_act_lane);
      tenc_wgt_sum[lane*TENC_SUM_W+:TENC_SUM_W] = lane_sum(tenc_wgt_lane);
    end
  end

  // Register the schedule in three stages behind stage 1
  always @(posedge clk) begin
    tenc_act_max_s2 <= tenc_act_max;
    tenc_wgt_max_s2 <= tenc_wgt_max;
    tenc_act_sum_s2 <= tenc_act_sum;
    tenc_wgt_sum_s2 <= tenc_wgt_sum;
    tenc_len_s4     <= tenc_len;
    tenc_pairs_s4   <= step_sum(tenc_pairs_s3);
  end

  generate
    for (ln = 0; ln < NPU_LANES; ln = ln + 1) begin : g_lane_product
      always @(posedge clk) begin
        tenc_len_s3[ln*NPU_LEN_W+:NPU_LEN_W] <=
            tenc_act_max_s2[ln*TENC_CNT_W+:TENC_CNT_W] * tenc_wgt_max_s2[ln*TENC_CNT_W+:TENC_CNT_W];
        tenc_pairs_s3[ln*NPU_PAIRS_W+:NPU_PAIRS_W] <=
            tenc_act_sum_s2[ln*TENC_SUM_W+:TENC_SUM_W] * tenc_wgt_sum_s2[ln*TENC_SUM_W+:TENC_SUM_W];
      end
    end
  endgenerate

  // Stretch the step to the minimum length of the set
  assign tenc_len = (step_max(tenc_len_s3) > tenc_lmin_s1) ? step_max(tenc_len_s3) : tenc_lmin_s1;

  // Start the step decided in the previous cycle unless a clear arrives
  assign tenc_engine_free = !tenc_step || (tenc_left == {NPU_LEN_W{1'b0}});
  assign tenc_start = tenc_start_due && !cmd_clear;
  assign tenc_continue = tenc_step && (tenc_left != {NPU_LEN_W{1'b0}});
  assign tenc_left_next = tenc_start ? tenc_len_s4 - 1'b1 : tenc_left - 1'b1;
  assign tenc_window_next = tenc_start ? {TENC_WIN_W{1'b0}} : tenc_window + 1'b1;

  // Decide one cycle ahead whether the next cycle starts a step, from the state
  // this cycle leaves behind: the schedule is ready, the last step ends and the
  // drain has room. The registered decision is copied into every lane,
  // so no enable of the serializers passes through logic in its own cycle. A
  // drain acknowledge therefore frees a held last step one cycle later.
  assign tenc_sched_next = tenc_valid_s1 && !tenc_start && (tenc_age_s1 >= TENC_SCHED_NEAR);
  assign tenc_free_next = !tenc_step || (tenc_left <= TENC_LEFT_ONE);
  // Hold a pass's last step until every earlier pass has left the drain, so the copy finds it free
  assign tenc_earlier_next = tenc_credit - {{(TENC_CREDIT_W - 1) {1'b0}}, post_drain_ack} -
      {{(TENC_CREDIT_W - 1) {1'b0}}, !tenc_first_s1};
  assign tenc_credit_next = !tenc_last_s1 || (tenc_earlier_next == {TENC_CREDIT_W{1'b0}});
  assign tenc_start_next = !cmd_clear && tenc_sched_next && tenc_free_next && tenc_credit_next;
  assign tenc_continue_next = !cmd_clear && (tenc_start ? (tenc_len_s4 != TENC_LEFT_ONE) :
      (tenc_continue && (tenc_left != TENC_LEFT_ONE)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tenc_start_due <= 1'b0;
    else tenc_start_due <= tenc_start_next;
  end

  // Count passes started and not yet acknowledged
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenc_credit <= {TENC_CREDIT_W{1'b0}};
    end else if (cmd_clear) begin
      tenc_credit <= {TENC_CREDIT_W{1'b0}};
    end else begin
      tenc_credit <= tenc_credit + {{(TENC_CREDIT_W - 1) {1'b0}}, tenc_start && tenc_first_s1} -
          {{(TENC_CREDIT_W - 1) {1'b0}}, post_drain_ack};
    end
  end

  // Run the step counter, window and cycle controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenc_step            <= 1'b0;
      tenc_left            <= {NPU_LEN_W{1'b0}};
      tenc_window          <= {TENC_WIN_W{1'b0}};
      tenc_pass_end        <= 1'b0;
      tenc_cyc_acc         <= 1'b0;
      tenc_cyc_flush       <= 1'b0;
      tenc_cyc_last        <= 1'b0;
      tenc_row_mask        <= {NPU_ROWS{1'b0}};
      tenc_col_mask        <= {NPU_COLS{1'b0}};
      tenc_stat_start      <= 1'b0;
      tenc_stat_pairs      <= {NPU_PAIRS_W{1'b0}};
      tenc_stat_tag        <= {NPU_TAG_W{1'b0}};
      tenc_stat_wait_drain <= 1'b0;
    end else if (cmd_clear) begin
      tenc_step            <= 1'b0;
      tenc_left            <= {NPU_LEN_W{1'b0}};
      tenc_cyc_flush       <= 1'b0;
      tenc_cyc_last        <= 1'b0;
      tenc_stat_start      <= 1'b0;
      tenc_stat_wait_drain <= 1'b0;
    end else begin
      tenc_stat_start      <= tenc_start;
      tenc_stat_wait_drain <= tenc_sched_done && tenc_engine_free && !tenc_start_due;
      if (tenc_start) begin
        tenc_step       <= 1'b1;
        tenc_pass_end   <= tenc_last_s1;
        tenc_cyc_acc    <= tenc_acc_s1;
        tenc_row_mask   <= tenc_row_mask_s1;
        tenc_col_mask   <= tenc_col_mask_s1;
        tenc_stat_pairs <= tenc_pairs_s4;
        tenc_stat_tag   <= tenc_tag_s1;
      end
      if (tenc_start || tenc_continue) begin
        tenc_left <= tenc_left_next;
        tenc_window <= tenc_window_next;
        tenc_cyc_flush <= (tenc_window_next == TENC_WIN_LAST) ||
            (tenc_left_next == {NPU_LEN_W{1'b0}});
        tenc_cyc_last  <= (tenc_start ? tenc_last_s1 : tenc_pass_end) &&
            (tenc_left_next == {NPU_LEN_W{1'b0}});
      end else begin
        tenc_step      <= 1'b0;
        tenc_cyc_flush <= 1'b0;
        tenc_cyc_last  <= 1'b0;
      end
    end
  end

  assign tenc_cyc_valid = tenc_step;
  assign tenc_stat_step = tenc_step;

  // Serialize each lane across its columns and rows
  generate
    for (ln = 0; ln < NPU_LANES; ln = ln + 1) begin : g_lane
      wire [NPU_COLS*NPU_OPD_W-1:0] lane_col_pos;
      wire [NPU_COLS*NPU_OPD_W-1:0] lane_col_neg;
      wire [NPU_ROWS*NPU_OPD_W-1:0] lane_row_pos;
      wire [NPU_ROWS*NPU_OPD_W-1:0] lane_row_neg;
      wire [NPU_COLS-1:0] lane_col_valid;
      wire [NPU_COLS-1:0] lane_col_sign;
      wire [NPU_COLS*NPU_EXP_W-1:0] lane_col_exp;
      wire [NPU_ROWS-1:0] lane_row_valid;
      wire [NPU_ROWS-1:0] lane_row_sign;
      wire [NPU_ROWS*NPU_EXP_W-1:0] lane_row_exp;

      for (slot = 0; slot < NPU_COLS; slot = slot + 1) begin : g_col
        localparam integer OPD = slot * NPU_LANES + ln;
        assign lane_col_pos[slot*NPU_OPD_W+:NPU_OPD_W] = tenc_act_pos[OPD*NPU_OPD_W+:NPU_OPD_W];
        assign lane_col_neg[slot*NPU_OPD_W+:NPU_OPD_W] = tenc_act_neg[OPD*NPU_OPD_W+:NPU_OPD_W];
        assign tenc_col_valid[OPD] = lane_col_valid[slot];
        assign tenc_col_sign[OPD] = lane_col_sign[slot];
        assign tenc_col_exp[OPD*NPU_EXP_W+:NPU_EXP_W] = lane_col_exp[slot*NPU_EXP_W+:NPU_EXP_W];
      end
      for (slot = 0; slot < NPU_ROWS; slot = slot + 1) begin : g_row
        localparam integer OPD = slot * NPU_LANES + ln;
        assign lane_row_pos[slot*NPU_OPD_W+:NPU_OPD_W] = tenc_wgt_pos[OPD*NPU_OPD_W+:NPU_OPD_W];
        assign lane_row_neg[slot*NPU_OPD_W+:NPU_OPD_W] = tenc_wgt_neg[OPD*NPU_OPD_W+:NPU_OPD_W];
        assign tenc_row_valid[OPD] = lane_row_valid[slot];
        assign tenc_row_sign[OPD] = lane_row_sign[slot];
        assign tenc_row_exp[OPD*NPU_EXP_W+:NPU_EXP_W] = lane_row_exp[slot*NPU_EXP_W+:NPU_EXP_W];
      end

      wf_tenc_lane u_lane (
          .clk               (clk),
          .rst_n             (rst_n),
          .cmd_clear         (cmd_clear_lane[ln]),
          .lane_start_next   (tenc_start_next),
          .lane_continue_next(tenc_continue_next),
          .lane_act_max      (tenc_act_max_s2[ln*TENC_CNT_W+:TENC_CNT_W]),
          .lane_wgt_max      (tenc_wgt_max_s2[ln*TENC_CNT_W+:TENC_CNT_W]),
          .lane_col_pos      (lane_col_pos),
          .lane_col_neg      (lane_col_neg),
          .lane_row_pos      (lane_row_pos),
          .lane_row_neg      (lane_row_neg),
          .lane_col_valid    (lane_col_valid),
          .lane_col_sign     (lane_col_sign),
          .lane_col_exp      (lane_col_exp),
          .lane_row_valid    (lane_row_valid),
          .lane_row_sign     (lane_row_sign),
          .lane_row_exp      (lane_row_exp)
      );
    end
  endgenerate

endmodule
