// Term encoder testbench

module tb_tenc;

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_CYCLES = 400000;
  localparam int MAX_TERMS = 8;
  localparam int PE_LANES = NPU_ROWS * NPU_COLS * NPU_LANES;
  localparam int START_DELAY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                               cmd_clear = 1'b0;
  logic                               opf_set_valid = 1'b0;
  wire                                tenc_set_ready;
  logic [          NPU_COL_OPD_W-1:0] opf_set_act = '0;
  logic [          NPU_ROW_OPD_W-1:0] opf_set_wgt = '0;
  logic                               opf_set_wgt_reuse = 1'b0;
  logic [              NPU_LEN_W-1:0] opf_set_lmin = 7'd4;
  logic                               opf_set_acc = 1'b0;
  logic                               opf_set_first = 1'b0;
  logic                               opf_set_last = 1'b0;
  logic [               NPU_ROWS-1:0] opf_set_row_mask = '0;
  logic [               NPU_COLS-1:0] opf_set_col_mask = '0;
  logic [              NPU_TAG_W-1:0] opf_set_tag = '0;
  wire  [          NPU_COL_LANES-1:0] tenc_col_valid;
  wire  [          NPU_COL_LANES-1:0] tenc_col_sign;
  wire  [NPU_COL_LANES*NPU_EXP_W-1:0] tenc_col_exp;
  wire  [          NPU_ROW_LANES-1:0] tenc_row_valid;
  wire  [          NPU_ROW_LANES-1:0] tenc_row_sign;
  wire  [NPU_ROW_LANES*NPU_EXP_W-1:0] tenc_row_exp;
  wire                                tenc_cyc_valid;
  wire                                tenc_cyc_acc;
  wire                                tenc_cyc_flush;
  wire                                tenc_cyc_last;
  wire  [               NPU_ROWS-1:0] tenc_row_mask;
  wire  [               NPU_COLS-1:0] tenc_col_mask;
  logic                               post_drain_ack = 1'b0;
  wire                                tenc_stat_step;
  wire                                tenc_stat_start;
  wire  [            NPU_PAIRS_W-1:0] tenc_stat_pairs;
  wire  [              NPU_TAG_W-1:0] tenc_stat_tag;
  wire                                tenc_stat_wait_drain;

  wf_tenc u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_clear           (cmd_clear),
      .cmd_clear_lane      ({NPU_LANES{cmd_clear}}),
      .opf_set_valid       (opf_set_valid),
      .tenc_set_ready      (tenc_set_ready),
      .opf_set_act         (opf_set_act),
      .opf_set_wgt         (opf_set_wgt),
      .opf_set_wgt_reuse   (opf_set_wgt_reuse),
      .opf_set_lmin        (opf_set_lmin),
      .opf_set_acc         (opf_set_acc),
      .opf_set_first       (opf_set_first),
      .opf_set_last        (opf_set_last),
      .opf_set_row_mask    (opf_set_row_mask),
      .opf_set_col_mask    (opf_set_col_mask),
      .opf_set_tag         (opf_set_tag),
      .tenc_col_valid      (tenc_col_valid),
      .tenc_col_sign       (tenc_col_sign),
      .tenc_col_exp        (tenc_col_exp),
      .tenc_row_valid      (tenc_row_valid),
      .tenc_row_sign       (tenc_row_sign),
      .tenc_row_exp        (tenc_row_exp),
      .tenc_cyc_valid      (tenc_cyc_valid),
      .tenc_cyc_acc        (tenc_cyc_acc),
      .tenc_cyc_flush      (tenc_cyc_flush),
      .tenc_cyc_last       (tenc_cyc_last),
      .tenc_row_mask       (tenc_row_mask),
      .tenc_col_mask       (tenc_col_mask),
      .post_drain_ack      (post_drain_ack),
      .tenc_stat_step      (tenc_stat_step),
      .tenc_stat_start     (tenc_stat_start),
      .tenc_stat_pairs     (tenc_stat_pairs),
      .tenc_stat_tag       (tenc_stat_tag),
      .tenc_stat_wait_drain(tenc_stat_wait_drain)
  );

  // Standalone recoder for the exhaustive sweep
  logic [NPU_OPD_W-1:0] naf_operand;
  wire  [NPU_OPD_W-1:0] naf_pos;
  wire  [NPU_OPD_W-1:0] naf_neg;

  wf_tenc_naf u_naf (
      .naf_operand(naf_operand),
      .naf_pos    (naf_pos),
      .naf_neg    (naf_neg)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, msg);
  endtask

  // Recode with the textbook digit loop
  function automatic void ref_naf(input int value, output logic [NPU_OPD_W-1:0] pos,
                                  output logic [NPU_OPD_W-1:0] neg, output bit overflow);
    int x = value;
    pos = '0;
    neg = '0;
    overflow = 0;
    for (int i = 0; x != 0; i++) begin
      if (x & 1) begin
        automatic int d = 2 - (x & 3);
        if (i >= NPU_OPD_W) overflow = 1;
        else if (d == 1) pos[i] = 1'b1;
        else neg[i] = 1'b1;
        x = x - d;
      end
      x = x >>> 1;
    end
  endfunction

  // Operand sets
  class opset;
    int act[NPU_COL_LANES];
    int wgt[NPU_ROW_LANES];
    bit reuse;
    int lmin;
    bit acc;
    bit first;
    bit last;
    logic [NPU_ROWS-1:0] row_mask;
    logic [NPU_COLS-1:0] col_mask;
    logic [NPU_TAG_W-1:0] tag;
    int accept_cycle;
  endclass

  opset pending[$];
  bit light = 0;
  opset drive_set;
  int last_wgt[NPU_ROW_LANES];

  // Pick an operand in the style of the lane
  function automatic int pick_operand(input int style);
    int special[10] = '{85, -85, 21845, -21845, -128, -32768, 127, 32767, 1, -1};
    case (style)
      0: return 0;
      1: return ($urandom % 4 == 0) ? 0 : (($urandom % 2) ? 1 : -1) * (1 << ($urandom % 15));
      2: return int'($signed(8'($urandom)));
      3: return int'($signed(16'($urandom)));
      default: return special[$urandom%10];
    endcase
  endfunction

  function automatic opset make_set(input bit reuse, input bit first, input bit last,
                                    input bit acc);
    opset s = new();
    int   act_style [NPU_LANES];
    int   wgt_style [NPU_LANES];
    for (int l = 0; l < NPU_LANES; l++) begin
      act_style[l] = light ? $urandom % 3 : $urandom % 6;
      wgt_style[l] = light ? $urandom % 2 : $urandom % 6;
    end
    for (int i = 0; i < NPU_COL_LANES; i++) s.act[i] = pick_operand(act_style[i%NPU_LANES]);
    for (int i = 0; i < NPU_ROW_LANES; i++)
    s.wgt[i] = reuse ? last_wgt[i] : pick_operand(wgt_style[i%NPU_LANES]);
    s.reuse = reuse;
    s.first = first;
    s.last  = last;
    s.acc   = acc;
    s.lmin  = ($urandom % 3 == 0) ? 4 + $urandom % 60 : 4 + $urandom % 4;
    if ($urandom % 20 == 0) s.lmin = 127;
    if (light) s.lmin = 4;
    s.row_mask = 8'($urandom);
    s.col_mask = 8'($urandom);
    s.tag = 4'($urandom);
    return s;
  endfunction

  // Drive one set and wait until it is taken, with garbage in place of reused weights
  task automatic send(input opset s);
    @(negedge clk);
    drive_set = s;
    for (int i = 0; i < NPU_COL_LANES; i++) opf_set_act[i*NPU_OPD_W+:NPU_OPD_W] = 16'(s.act[i]);
    for (int i = 0; i < NPU_ROW_LANES; i++)
      opf_set_wgt[i*NPU_OPD_W+:NPU_OPD_W] = s.reuse ? 16'($urandom) : 16'(s.wgt[i]);
    if (!s.reuse) for (int i = 0; i < NPU_ROW_LANES; i++) last_wgt[i] = s.wgt[i];
    opf_set_wgt_reuse = s.reuse;
    opf_set_lmin = 7'(s.lmin);
    opf_set_acc = s.acc;
    opf_set_first = s.first;
    opf_set_last = s.last;
    opf_set_row_mask = s.row_mask;
    opf_set_col_mask = s.col_mask;
    opf_set_tag = s.tag;
    opf_set_valid = 1'b1;
    do @(posedge clk); while (!tenc_set_ready);
  endtask

  task automatic idle(input int cycles);
    @(negedge clk);
    opf_set_valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // Send passes of chunks, two steps per chunk with the second reusing weights
  task automatic send_passes(input int passes, input int max_gap);
    for (int p = 0; p < passes; p++) begin
      int chunks = 1 + $urandom % 3;
      bit two_rows = ($urandom % 4) != 0;
      for (int k = 0; k < chunks; k++) begin
        for (int step = 0; step < (two_rows ? 2 : 1); step++) begin
          send(make_set(
               step == 1,
               k == 0 && step == 0,
               k == chunks - 1 && step == (two_rows ? 1 : 0),
               step == 1
               ));
          if (max_gap > 0 && $urandom % 3 == 0) idle($urandom % max_gap);
        end
      end
    end
    idle(0);
  endtask

  // Acknowledge each pass end after a random delay, as the post-processor would
  int ack_min = 1;
  int ack_span = 3;
  int ack_due[$];
  int cycle = 0;

  always @(negedge clk) begin
    post_drain_ack <= 1'b0;
    if (ack_due.size() != 0 && ack_due[0] <= cycle) begin
      post_drain_ack <= 1'b1;
      void'(ack_due.pop_front());
    end
  end

  // Reference step
  int ref_act_terms[NPU_COL_LANES];
  int ref_wgt_terms[NPU_ROW_LANES];
  int ref_act_exp[NPU_COL_LANES][MAX_TERMS];
  bit ref_act_sign[NPU_COL_LANES][MAX_TERMS];
  int ref_wgt_exp[NPU_ROW_LANES][MAX_TERMS];
  bit ref_wgt_sign[NPU_ROW_LANES][MAX_TERMS];
  int ref_amax[NPU_LANES];
  int ref_wmax[NPU_LANES];
  int ref_len;
  int ref_pairs;
  longint pe_product[PE_LANES];
  int pe_pairs[PE_LANES];
  opset cur;
  bit stepping = 0;
  int step_cycle = 0;

  // Expectations for the next cycle
  bit expect_start = 0;
  bit expect_wait = 0;
  int passes_started = 0;
  int acks_seen = 0;

  // Coverage counts
  int steps_checked = 0;
  int back_to_back = 0;
  int wait_cycles = 0;
  int reuse_steps = 0;
  int idle_lanes = 0;
  int long_steps = 0;

  function automatic void split_terms(input int value, output int count, output int exps[MAX_TERMS],
                                      output bit signs[MAX_TERMS]);
    logic [NPU_OPD_W-1:0] pos;
    logic [NPU_OPD_W-1:0] neg;
    bit overflow;
    ref_naf(value, pos, neg, overflow);
    count = 0;
    for (int i = 0; i < NPU_OPD_W; i++) begin
      if (pos[i] || neg[i]) begin
        exps[count]  = i;
        signs[count] = neg[i];
        count++;
      end
    end
  endfunction

  function automatic void plan_step(input opset s);
    int best = 0;
    int act_sum  [NPU_LANES];
    int wgt_sum  [NPU_LANES];
    ref_pairs = 0;
    for (int l = 0; l < NPU_LANES; l++) begin
      ref_amax[l] = 0;
      ref_wmax[l] = 0;
      act_sum[l]  = 0;
      wgt_sum[l]  = 0;
    end
    for (int i = 0; i < NPU_COL_LANES; i++) begin
      split_terms(s.act[i], ref_act_terms[i], ref_act_exp[i], ref_act_sign[i]);
      if (ref_act_terms[i] > ref_amax[i%NPU_LANES]) ref_amax[i%NPU_LANES] = ref_act_terms[i];
      act_sum[i%NPU_LANES] += ref_act_terms[i];
    end
    for (int i = 0; i < NPU_ROW_LANES; i++) begin
      split_terms(s.wgt[i], ref_wgt_terms[i], ref_wgt_exp[i], ref_wgt_sign[i]);
      if (ref_wgt_terms[i] > ref_wmax[i%NPU_LANES]) ref_wmax[i%NPU_LANES] = ref_wgt_terms[i];
      wgt_sum[i%NPU_LANES] += ref_wgt_terms[i];
    end
    for (int l = 0; l < NPU_LANES; l++) begin
      if (ref_amax[l] * ref_wmax[l] > best) best = ref_amax[l] * ref_wmax[l];
      if (ref_amax[l] * ref_wmax[l] == 0) idle_lanes++;
      ref_pairs += act_sum[l] * wgt_sum[l];
    end
    ref_len = (s.lmin > best) ? s.lmin : best;
    if (best > s.lmin) long_steps++;
    for (int i = 0; i < PE_LANES; i++) begin
      pe_product[i] = 0;
      pe_pairs[i]   = 0;
    end
  endfunction

  logic [NPU_COL_LANES-1:0] prev_col_sign;
  logic [NPU_COL_LANES*NPU_EXP_W-1:0] prev_col_exp;
  logic [NPU_ROW_LANES-1:0] prev_row_sign;
  logic [NPU_ROW_LANES*NPU_EXP_W-1:0] prev_row_exp;

  // Check one bus lane against its expected term or its held value
  task automatic check_lane(input string name, input int index, input bit valid, input bit sign,
                            input int exp, input bit want_valid, input bit want_sign,
                            input int want_exp, input bit prev_sign, input int prev_exp);
    if (valid !== want_valid) begin
      fail($sformatf(
           "%s %0d valid %0d, expected %0d at step cycle %0d",
           name,
           index,
           valid,
           want_valid,
           step_cycle
           ));
    end else if (want_valid && (sign !== want_sign || exp != want_exp)) begin
      fail($sformatf(
           "%s %0d term %0s2^%0d, expected %0s2^%0d",
           name,
           index,
           sign ? "-" : "+",
           exp,
           want_sign ? "-" : "+",
           want_exp
           ));
    end else if (!want_valid && (sign !== prev_sign || exp != prev_exp)) begin
      fail($sformatf("%s %0d changed while held", name, index));
    end
  endtask

  // Monitor every cycle of the buses
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      prev_col_sign = tenc_col_sign;
      prev_col_exp  = tenc_col_exp;
      prev_row_sign = tenc_row_sign;
      prev_row_exp  = tenc_row_exp;
    end else begin
      cycle <= cycle + 1;

      // Check start and drain-wait timing against the credit rule
      if (tenc_stat_start !== expect_start)
        fail($sformatf("step start %0d, expected %0d", tenc_stat_start, expect_start));
      if (tenc_stat_wait_drain !== expect_wait)
        fail($sformatf("wait_drain %0d, expected %0d", tenc_stat_wait_drain, expect_wait));
      if (tenc_stat_wait_drain) wait_cycles++;
      if (tenc_stat_step !== tenc_cyc_valid) fail("stat_step differs from cyc_valid");

      // Close or open steps
      if (stepping && (!tenc_cyc_valid || tenc_stat_start)) begin
        if (step_cycle != ref_len)
          fail($sformatf("step lasted %0d, expected %0d", step_cycle, ref_len));
        stepping = 0;
      end
      if (tenc_cyc_valid && !stepping && !tenc_stat_start) fail("step cycle without a start");
      if (tenc_stat_start) begin
        if (pending.size() == 0) begin
          fail("step started with no set pending");
        end else begin
          cur = pending.pop_front();
          plan_step(cur);
          stepping   = 1;
          step_cycle = 0;
          steps_checked++;
          if (cur.reuse) reuse_steps++;
          if (cur.first) passes_started++;
          if (tenc_stat_pairs != NPU_PAIRS_W'(ref_pairs))
            fail($sformatf("pairs %0d, expected %0d", tenc_stat_pairs, ref_pairs));
        end
      end

      // Compare the buses with the serializer rule
      if (stepping) begin
        automatic int k = step_cycle;
        if (tenc_cyc_acc !== cur.acc) fail("cyc_acc");
        if (tenc_row_mask !== cur.row_mask || tenc_col_mask !== cur.col_mask) fail("masks");
        if (tenc_stat_tag !== cur.tag) fail("stat_tag");
        if (tenc_cyc_flush !== ((k % NPU_HIST_WINDOW) == NPU_HIST_WINDOW - 1 || k == ref_len - 1))
          fail($sformatf("flush %0d at step cycle %0d of %0d", tenc_cyc_flush, k, ref_len));
        if (tenc_cyc_last !== (cur.last && k == ref_len - 1)) fail("cyc_last");
        for (int i = 0; i < NPU_COL_LANES; i++) begin
          automatic int l = i % NPU_LANES;
          automatic int w = ref_wmax[l];
          automatic
          bit
          want = w != 0 && k < ref_amax[l] * w && k / (w == 0 ? 1 : w) < ref_act_terms[i];
          automatic int t = want ? k / w : 0;
          check_lane("column lane", i, tenc_col_valid[i], tenc_col_sign[i],
                     tenc_col_exp[i*NPU_EXP_W+:NPU_EXP_W], want, ref_act_sign[i][t],
                     ref_act_exp[i][t], prev_col_sign[i], prev_col_exp[i*NPU_EXP_W+:NPU_EXP_W]);
        end
        for (int i = 0; i < NPU_ROW_LANES; i++) begin
          automatic int l = i % NPU_LANES;
          automatic int w = ref_wmax[l];
          automatic
          bit
          want = w != 0 && k < ref_amax[l] * w && k % (w == 0 ? 1 : w) < ref_wgt_terms[i];
          automatic int t = want ? k % w : 0;
          check_lane("row lane", i, tenc_row_valid[i], tenc_row_sign[i],
                     tenc_row_exp[i*NPU_EXP_W+:NPU_EXP_W], want, ref_wgt_sign[i][t],
                     ref_wgt_exp[i][t], prev_row_sign[i], prev_row_exp[i*NPU_EXP_W+:NPU_EXP_W]);
        end

        // Accumulate what each PE lane would form
        for (int r = 0; r < NPU_ROWS; r++) begin
          for (int c = 0; c < NPU_COLS; c++) begin
            for (int l = 0; l < NPU_LANES; l++) begin
              automatic int a = c * NPU_LANES + l;
              automatic int b = r * NPU_LANES + l;
              if (tenc_col_valid[a] && tenc_row_valid[b]) begin
                automatic
                longint
                term = longint'(1) << (int'(tenc_col_exp[a*NPU_EXP_W+:NPU_EXP_W]) +
                                                         int'(tenc_row_exp[b*NPU_EXP_W+:NPU_EXP_W]));
                pe_product[(r*NPU_COLS+c)*NPU_LANES+l] += (tenc_col_sign[a] ^ tenc_row_sign[b]) ? -term : term;
                pe_pairs[(r*NPU_COLS+c)*NPU_LANES+l]++;
              end
            end
          end
        end
        step_cycle++;

        // Check products and pair counts at the end of the step
        if (step_cycle == ref_len) begin
          for (int r = 0; r < NPU_ROWS; r++) begin
            for (int c = 0; c < NPU_COLS; c++) begin
              for (int l = 0; l < NPU_LANES; l++) begin
                automatic int a = c * NPU_LANES + l;
                automatic int b = r * NPU_LANES + l;
                automatic int pe = (r * NPU_COLS + c) * NPU_LANES + l;
                if (pe_product[pe] != longint'(cur.act[a]) * longint'(cur.wgt[b]))
                  fail($sformatf(
                       "PE(%0d,%0d) lane %0d product %0d, expected %0d x %0d",
                       r,
                       c,
                       l,
                       pe_product[pe],
                       cur.act[a],
                       cur.wgt[b]
                       ));
                if (pe_pairs[pe] != ref_act_terms[a] * ref_wgt_terms[b])
                  fail($sformatf(
                       "PE(%0d,%0d) lane %0d pairs %0d, expected %0d",
                       r,
                       c,
                       l,
                       pe_pairs[pe],
                       ref_act_terms[a] * ref_wgt_terms[b]
                       ));
              end
            end
          end
          if (cur.last) ack_due.push_back(cycle + ack_min + $urandom % ack_span);
        end
      end else begin
        if (tenc_col_valid != '0 || tenc_row_valid != '0) fail("bus valid outside a step");
        if (tenc_col_sign != prev_col_sign || tenc_col_exp != prev_col_exp ||
            tenc_row_sign != prev_row_sign || tenc_row_exp != prev_row_exp)
          fail("bus changed outside a step");
        if (tenc_cyc_flush || tenc_cyc_last) fail("flush or last outside a step");
      end
      prev_col_sign = tenc_col_sign;
      prev_col_exp  = tenc_col_exp;
      prev_row_sign = tenc_row_sign;
      prev_row_exp  = tenc_row_exp;

      // Record a set taken this cycle
      if (opf_set_valid && tenc_set_ready) begin
        drive_set.accept_cycle = cycle;
        pending.push_back(drive_set);
      end

      // Work out whether the next cycle must start a step, counting acknowledges from earlier cycles
      begin
        automatic bit free = !stepping || step_cycle == ref_len;
        automatic bit ready = pending.size() != 0 && pending[0].accept_cycle <= cycle - START_DELAY;
        automatic
        bit
        credit = ready && (!pending[0].last ||
            passes_started - acks_seen - (pending[0].first ? 0 : 1) <= 0);
        if (stepping && step_cycle == ref_len && ready && credit) back_to_back++;
        expect_start = !cmd_clear && free && ready && credit;
        expect_wait  = !cmd_clear && free && ready && !credit;
      end
      if (post_drain_ack) acks_seen++;

      // Drop everything in flight on a clear
      if (cmd_clear) begin
        pending.delete();
        ack_due.delete();
        stepping = 0;
        passes_started = 0;
        acks_seen = 0;
      end
    end
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $finish;
  end

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 100) begin
      @(posedge clk);
      quiet = (pending.size() == 0 && !tenc_cyc_valid && ack_due.size() == 0) ? quiet + 1 : 0;
    end
  endtask

  initial begin
    logic [NPU_OPD_W-1:0] ref_pos;
    logic [NPU_OPD_W-1:0] ref_neg;
    bit overflow;
    static int max8 = 0;
    static int max16 = 0;
    opset s;

    // Sweep every 16-bit operand through the recoder
    $display("[tb_tenc] recoding all 65536 operands");
    for (int v = -32768; v < 32768; v++) begin
      automatic int sum = 0;
      int count;
      naf_operand = 16'(v);
      #1;
      ref_naf(v, ref_pos, ref_neg, overflow);
      if (overflow) fail($sformatf("reference NAF of %0d needs a digit above 15", v));
      if (naf_pos !== ref_pos || naf_neg !== ref_neg)
        fail($sformatf(
             "NAF of %0d: +%h -%h, expected +%h -%h", v, naf_pos, naf_neg, ref_pos, ref_neg));
      for (int i = 0; i < NPU_OPD_W; i++)
      sum += (naf_pos[i] ? (1 << i) : 0) - (naf_neg[i] ? (1 << i) : 0);
      if (sum != v) fail($sformatf("terms of %0d sum to %0d", v, sum));
      if ((naf_pos & naf_neg) != 0 || ((naf_pos | naf_neg) & ((naf_pos | naf_neg) >> 1)) != 0)
        fail($sformatf("digits of %0d are not in non-adjacent form", v));
      count = $countones(naf_pos | naf_neg);
      if (v >= -128 && v < 128 && count > max8) max8 = count;
      if (count > max16) max16 = count;
      if ((v == 85 || v == -128 || v == -32768 || v == 21845) &&
          count != ((v == 85) ? 4 : (v == 21845) ? 8 : 1))
        fail($sformatf("term count of %0d is %0d", v, count));
    end
    if (max8 != NPU_TERMS_INT8 || max16 != NPU_TERMS_INT16)
      fail($sformatf("worst term counts %0d and %0d", max8, max16));
    $display("[tb_tenc] recoding done: worst case %0d terms for INT8, %0d for INT16", max8, max16);

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Run lane 0 with a one-term and a four-term weight
    $display("[tb_tenc] mixed term counts on lane 0");
    s = make_set(0, 1, 1, 0);
    for (int i = 0; i < NPU_COL_LANES; i++) s.act[i] = 0;
    for (int i = 0; i < NPU_ROW_LANES; i++) s.wgt[i] = 0;
    for (int c = 0; c < NPU_COLS; c++) s.act[c*NPU_LANES] = (c % 2) ? 85 : 3 + c;
    s.wgt[0] = 1;
    s.wgt[NPU_LANES] = 85;
    s.lmin = 4;
    send(s);

    // Run worst-case operands everywhere
    $display("[tb_tenc] worst-case operands");
    s = make_set(0, 1, 1, 1);
    for (int i = 0; i < NPU_COL_LANES; i++) s.act[i] = 21845;
    for (int i = 0; i < NPU_ROW_LANES; i++) s.wgt[i] = -21845;
    s.lmin = 4;
    send(s);
    s = make_set(1, 1, 1, 0);
    for (int i = 0; i < NPU_COL_LANES; i++) s.act[i] = (i % 2) ? -32768 : -128;
    send(s);
    idle(0);
    wait_quiet();

    // Run random passes with sets always ready and prompt acknowledges
    $display("[tb_tenc] random passes, back to back");
    ack_min  = 1;
    ack_span = 3;
    send_passes(60, 0);
    wait_quiet();
    $display("[tb_tenc] %0d steps checked, %0d started back to back", steps_checked, back_to_back);

    // Use sparse operands so most steps last lmin
    $display("[tb_tenc] sparse passes at minimum step length");
    light = 1;
    send_passes(60, 0);
    wait_quiet();
    light = 0;
    $display("[tb_tenc] %0d steps checked, %0d started back to back", steps_checked, back_to_back);

    // Add random gaps and slow acknowledges
    $display("[tb_tenc] random passes, slow drain acknowledge");
    ack_min  = 5;
    ack_span = 120;
    send_passes(60, 6);
    wait_quiet();
    $display("[tb_tenc] %0d steps checked, %0d cycles waiting for the drain", steps_checked,
             wait_cycles);

    // Hold one-step passes back with a slow post-processor
    $display("[tb_tenc] one-step passes, slow drain acknowledge");
    ack_min  = 30;
    ack_span = 100;
    for (int i = 0; i < 20; i++) send(make_set(0, 1, 1, i % 2));
    idle(0);
    wait_quiet();
    $display("[tb_tenc] %0d steps checked, %0d cycles waiting for the drain", steps_checked,
             wait_cycles);

    // Clear in the middle of a step
    $display("[tb_tenc] clear while stepping");
    ack_min  = 200;
    ack_span = 10;
    for (int i = 0; i < 4; i++) send(make_set(i % 2, i % 2 == 0, i % 2 == 1, 0));
    idle(0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    cmd_clear = 1'b1;
    @(negedge clk);
    cmd_clear = 1'b0;
    if (tenc_cyc_valid || tenc_col_valid != '0 || tenc_row_valid != '0)
      fail("clear left a step running");
    repeat (10) begin
      @(negedge clk);
      if (tenc_cyc_valid || tenc_set_ready !== 1'b1) fail("encoder not idle after clear");
    end

    // Clear in the cycle a registered start is due, so the lanes load while the clear wins
    $display("[tb_tenc] clear as a step is due to start");
    repeat (3) begin
      send(make_set(0, 1, 1, 0));
      idle(0);
      while (!u_dut.tenc_start_due) @(negedge clk);
      cmd_clear = 1'b1;
      @(negedge clk);
      cmd_clear = 1'b0;
      if (tenc_cyc_valid || tenc_col_valid != '0 || tenc_row_valid != '0)
        fail("clear let a due step start");
      repeat (10) begin
        @(negedge clk);
        if (tenc_cyc_valid || tenc_set_ready !== 1'b1) fail("encoder not idle after clear");
      end
    end
    ack_min  = 1;
    ack_span = 40;
    send_passes(20, 4);
    wait_quiet();

    // Report the counts
    $display(
        "[tb_tenc] %0d steps, %0d back to back, %0d reuse, %0d drain-wait cycles, %0d steps longer than lmin, %0d idle lanes",
        steps_checked, back_to_back, reuse_steps, wait_cycles, long_steps, idle_lanes);
    if (back_to_back < 50) fail("too few back-to-back steps");
    if (wait_cycles == 0) fail("drain credit never held a pass");
    if (reuse_steps < 50) fail("too few reused weight sets");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
