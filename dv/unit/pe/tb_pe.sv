// PE array unit testbench

module tb_pe;

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PES = NPU_ROWS * NPU_COLS;
  localparam int MAX_TERMS = 4;
  localparam int DRAIN_LATENCY = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LANE_STATE_W = 3 * NPU_LANES + NPU_LANES * NPU_PEXP_W;
  localparam int HIST_STATE_W = 2 * NPU_HIST_BINS * NPU_HIST_CNT_W + 1;
  localparam int TREE_STATE_W = 3 * NPU_ACC_W + 2;
  localparam int ACC_STATE_W = 2 * NPU_ACC_W;
  localparam real TOGGLE_TARGET = 0.60;

  typedef struct packed {
    logic                               valid;
    logic                               acc;
    logic                               flush;
    logic                               last;
    logic                               first;
    logic [NPU_ROWS-1:0]                row_mask;
    logic [NPU_COLS-1:0]                col_mask;
    logic [NPU_COL_LANES-1:0]           col_valid;
    logic [NPU_COL_LANES-1:0]           col_sign;
    logic [NPU_COL_LANES*NPU_EXP_W-1:0] col_exp;
    logic [NPU_ROW_LANES-1:0]           row_valid;
    logic [NPU_ROW_LANES-1:0]           row_sign;
    logic [NPU_ROW_LANES*NPU_EXP_W-1:0] row_exp;
  } cycle_t;

  typedef struct packed {
    logic [NPU_DRAIN_W-1:0] data;
    longint                 due;
  } drain_t;

  // Terms of one step, before any activation is zeroed
  class step_terms;
    int act_count[NPU_COLS][NPU_LANES];
    int act_exp  [NPU_COLS][NPU_LANES] [MAX_TERMS];
    bit act_sign [NPU_COLS][NPU_LANES] [MAX_TERMS];
    int wgt_count[NPU_ROWS][NPU_LANES];
    int wgt_exp  [NPU_ROWS][NPU_LANES] [MAX_TERMS];
    bit wgt_sign [NPU_ROWS][NPU_LANES] [MAX_TERMS];
    bit act_zero [NPU_COLS][NPU_LANES];
    bit acc;

    // Fill with random terms; wrap mode uses only the top exponents
    function void fill(int max_terms, bit wrap, int neg_pct);
      acc = 1'($urandom_range(0, 1));
      for (int index = 0; index < NPU_COL_LANES * MAX_TERMS; index++) begin
        int col;
        int lane;
        int term;
        col  = index / (NPU_LANES * MAX_TERMS);
        lane = (index / MAX_TERMS) % NPU_LANES;
        term = index % MAX_TERMS;
        if (term == 0) begin
          act_count[col][lane] = $urandom_range(1, max_terms);
          act_zero[col][lane]  = 1'b0;
        end
        act_exp[col][lane][term]  = wrap ? 15 - $urandom_range(0, 1) : $urandom_range(0, 15);
        act_sign[col][lane][term] = ($urandom_range(0, 99) < neg_pct);
      end
      for (int index = 0; index < NPU_ROW_LANES * MAX_TERMS; index++) begin
        int row;
        int lane;
        int term;
        row  = index / (NPU_LANES * MAX_TERMS);
        lane = (index / MAX_TERMS) % NPU_LANES;
        term = index % MAX_TERMS;
        if (term == 0) wgt_count[row][lane] = $urandom_range(wrap ? 1 : 0, max_terms);
        wgt_exp[row][lane][term]  = wrap ? 15 - $urandom_range(0, 1) : $urandom_range(0, 15);
        wgt_sign[row][lane][term] = ($urandom_range(0, 99) < neg_pct);
      end
    endfunction

    // Recode a value into non-adjacent form, least significant term first
    function automatic int naf(int value, ref int exps[MAX_TERMS], ref bit signs[MAX_TERMS]);
      int count;
      int exponent;
      count    = 0;
      exponent = 0;
      while (value != 0) begin
        if (value % 2 != 0) begin
          int digit;
          digit = ((value % 4 + 4) % 4 == 1) ? 1 : -1;
          exps[count] = exponent;
          signs[count] = (digit < 0);
          count++;
          value -= digit;
        end
        value = value / 2;
        exponent++;
      end
      return count;
    endfunction

    // Fill from INT8 operands, with activations of 1 to 127 that may be
    // zeroed and with signed weights
    function void fill_int8(int zero_pct);
      acc = 1'($urandom_range(0, 1));
      for (int index = 0; index < NPU_COL_LANES; index++) begin
        int exps [MAX_TERMS];
        bit signs[MAX_TERMS];
        int col;
        int lane;
        col = index / NPU_LANES;
        lane = index % NPU_LANES;
        act_count[col][lane] = naf($urandom_range(1, 127), exps, signs);
        act_exp[col][lane] = exps;
        act_sign[col][lane] = signs;
        act_zero[col][lane] = ($urandom_range(0, 99) < zero_pct);
      end
      for (int index = 0; index < NPU_ROW_LANES; index++) begin
        int exps [MAX_TERMS];
        bit signs[MAX_TERMS];
        int row;
        int lane;
        row = index / NPU_LANES;
        lane = index % NPU_LANES;
        wgt_count[row][lane] = naf(int'($urandom_range(0, 254)) - 127, exps, signs);
        wgt_exp[row][lane] = exps;
        wgt_sign[row][lane] = signs;
      end
    endfunction
  endclass

  logic clk;
  logic rst_n;
  logic cmd_clear;
  logic regs_pwr_en;
  cycle_t bus;
  logic post_drain_ack;
  logic arr_drain_valid;
  logic [NPU_DRAIN_W-1:0] arr_drain_data;

  wf_pe_array dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_clear      (cmd_clear),
      .regs_pwr_en    (regs_pwr_en),
      .tenc_col_valid (bus.col_valid),
      .tenc_col_sign  (bus.col_sign),
      .tenc_col_exp   (bus.col_exp),
      .tenc_row_valid (bus.row_valid),
      .tenc_row_sign  (bus.row_sign),
      .tenc_row_exp   (bus.row_exp),
      .tenc_cyc_valid (bus.valid),
      .tenc_cyc_acc   (bus.acc),
      .tenc_cyc_flush (bus.flush),
      .tenc_cyc_last  (bus.last),
      .tenc_row_mask  (bus.row_mask),
      .tenc_col_mask  (bus.col_mask),
      .arr_drain_valid(arr_drain_valid),
      .arr_drain_data (arr_drain_data),
      .post_drain_ack (post_drain_ack)
  );

  // Stimulus and bookkeeping
  cycle_t                 stream         [  $];
  int                     ack_delay      [  $];
  drain_t                 expected       [  $];
  cycle_t                 held;
  longint                 cycle;
  int                     errors;
  int                     drive_index;
  int                     passes_started;
  int                     passes_ended;
  int                     passes_acked;
  int                     passes_checked;
  bit                     drain_seen;
  longint                 ack_cycle;
  int                     pwr_mode;
  int                     clear_at;
  logic   [NPU_ACC_W-1:0] model_acc      [PES] [2];
  longint                 model_wide     [PES] [2];
  int                     wrapped_passes;

  // Toggle counting
  bit                     count_toggles;
  longint                 lane_toggles;
  longint                 hist_toggles;
  longint                 tree_toggles;
  longint                 acc_toggles;
  longint                 drain_toggles;

  // Gate and handshake coverage
  bit                     count_gates;
  longint                 pe_cycles;
  longint                 pe_clocked;
  bit                     ack_last;
  int                     copy_on_ack;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Count register toggles of every PE
  genvar row_g, col_g;
  generate
    for (row_g = 0; row_g < NPU_ROWS; row_g++) begin : g_row
      for (col_g = 0; col_g < NPU_COLS; col_g++) begin : g_col
        `define PE_PATH dut.g_row[row_g].g_col[col_g].u_pe
        logic [LANE_STATE_W-1:0] lane_state;
        logic [HIST_STATE_W-1:0] hist_state;
        logic [TREE_STATE_W-1:0] tree_state;
        logic [ ACC_STATE_W-1:0] acc_state;
        logic [LANE_STATE_W-1:0] lane_prev;
        logic [HIST_STATE_W-1:0] hist_prev;
        logic [TREE_STATE_W-1:0] tree_prev;
        logic [ ACC_STATE_W-1:0] acc_prev;

        assign lane_state = {`PE_PATH.pe_valid_s1, `PE_PATH.pe_sign_s1, `PE_PATH.pe_exp_s1};
        assign hist_state = {`PE_PATH.u_hist.hist_plane_s2, `PE_PATH.u_hist.hist_any_s2};
        assign tree_state = {
          `PE_PATH.u_addtree.tree_sum_s3,
          `PE_PATH.u_addtree.tree_carry_s3,
          `PE_PATH.u_addtree.tree_valid_s3,
          `PE_PATH.u_addtree.tree_valid_s4,
          `PE_PATH.u_addtree.tree_sum_s4
        };
        assign acc_state = {`PE_PATH.pe_acc0, `PE_PATH.pe_acc1};
        `undef PE_PATH

        always @(negedge clk) begin
          if (count_toggles) begin
            lane_toggles += $countones(lane_state ^ lane_prev);
            hist_toggles += $countones(hist_state ^ hist_prev);
            tree_toggles += $countones(tree_state ^ tree_prev);
            acc_toggles += $countones(acc_state ^ acc_prev);
          end
          if (count_gates) begin
            pe_cycles++;
            if (dut.g_row[row_g].g_col[col_g].pe_gate_en) pe_clocked++;
          end
          lane_prev <= lane_state;
          hist_prev <= hist_state;
          tree_prev <= tree_state;
          acc_prev  <= acc_state;
        end
      end
    end
  endgenerate

  logic [NPU_DRAIN_W-1:0] drain_prev;
  always @(negedge clk) begin
    if (count_toggles) drain_toggles += $countones(arr_drain_data ^ drain_prev);
    drain_prev <= arr_drain_data;
  end

  function automatic void fail(string reason);
    errors++;
    if (errors <= 10) $display("[%0d] ERROR: %s", cycle, reason);
  endfunction

  // Append one step in the term encoder's schedule
  task automatic emit_step(step_terms terms, bit first, bit last, logic [NPU_ROWS-1:0] row_mask,
                           logic [NPU_COLS-1:0] col_mask, bit use_zero, bit random_windows,
                           int gap_pct, bit garbage, int min_len);
    int act_max[NPU_LANES];
    int wgt_max[NPU_LANES];
    int step_len;
    int window;
    cycle_t entry;

    step_len = min_len;
    for (int lane = 0; lane < NPU_LANES; lane++) begin
      act_max[lane] = 0;
      wgt_max[lane] = 0;
    end
    for (int index = 0; index < NPU_COL_LANES; index++) begin
      int col;
      int lane;
      col  = index / NPU_LANES;
      lane = index % NPU_LANES;
      if (!(use_zero && terms.act_zero[col][lane]) && terms.act_count[col][lane] > act_max[lane])
        act_max[lane] = terms.act_count[col][lane];
    end
    for (int index = 0; index < NPU_ROW_LANES; index++) begin
      int row;
      int lane;
      row  = index / NPU_LANES;
      lane = index % NPU_LANES;
      if (terms.wgt_count[row][lane] > wgt_max[lane]) wgt_max[lane] = terms.wgt_count[row][lane];
    end
    for (int lane = 0; lane < NPU_LANES; lane++) begin
      if (act_max[lane] * wgt_max[lane] > step_len) step_len = act_max[lane] * wgt_max[lane];
    end

    window = 0;
    for (int step_cycle = 0; step_cycle < step_len; step_cycle++) begin
      entry          = held;
      entry.valid    = 1'b1;
      entry.acc      = terms.acc;
      entry.first    = first && (step_cycle == 0);
      entry.last     = last && (step_cycle == step_len - 1);
      entry.row_mask = row_mask;
      entry.col_mask = col_mask;

      // Hold activation term i for period i of W cycles
      for (int index = 0; index < NPU_COL_LANES; index++) begin
        int col;
        int lane;
        int period;
        int count;
        col = index / NPU_LANES;
        lane = index % NPU_LANES;
        period = (wgt_max[lane] == 0) ? MAX_TERMS : step_cycle / wgt_max[lane];
        count = (use_zero && terms.act_zero[col][lane]) ? 0 : terms.act_count[col][lane];
        entry.col_valid[index] = (period < count);
        if (period < count) begin
          entry.col_sign[index] = terms.act_sign[col][lane][period];
          entry.col_exp[index*NPU_EXP_W+:NPU_EXP_W] = 4'(terms.act_exp[col][lane][period]);
        end
      end

      // Issue weight terms in the first cycles of each period
      for (int index = 0; index < NPU_ROW_LANES; index++) begin
        int row;
        int lane;
        int period;
        int slot;
        row    = index / NPU_LANES;
        lane   = index % NPU_LANES;
        period = (wgt_max[lane] == 0) ? MAX_TERMS : step_cycle / wgt_max[lane];
        slot   = (wgt_max[lane] == 0) ? MAX_TERMS : step_cycle % wgt_max[lane];
        entry.row_valid[index] = (period < act_max[lane]) && (slot < terms.wgt_count[row][lane]);
        if (entry.row_valid[index]) begin
          entry.row_sign[index] = terms.wgt_sign[row][lane][slot];
          entry.row_exp[index*NPU_EXP_W+:NPU_EXP_W] = 4'(terms.wgt_exp[row][lane][slot]);
        end
      end

      entry.flush = (step_cycle == step_len - 1) || (window == NPU_HIST_WINDOW - 1)
          || (random_windows && $urandom_range(0, 3) == 0);
      window = entry.flush ? 0 : window + 1;
      stream.push_back(entry);
      held = entry;

      // Insert stalls, optionally with junk on the idle bus
      if (gap_pct > 0 && $urandom_range(0, 99) < gap_pct) begin
        int gap;
        gap = $urandom_range(1, 3);
        for (int idle = 0; idle < gap; idle++) begin
          entry = held;
          entry.valid = 1'b0;
          entry.first = 1'b0;
          if (garbage) begin
            entry.col_valid = {$urandom(), $urandom(), $urandom(), $urandom()};
            entry.row_valid = {$urandom(), $urandom(), $urandom(), $urandom()};
            entry.flush     = 1'($urandom_range(0, 1));
            entry.last      = 1'($urandom_range(0, 1));
            entry.acc       = 1'($urandom_range(0, 1));
          end else begin
            entry.col_valid = '0;
            entry.row_valid = '0;
            entry.flush     = 1'b0;
            entry.last      = 1'b0;
          end
          stream.push_back(entry);
        end
      end
    end
  endtask

  // Append a pass of random steps with one mask pair
  task automatic emit_pass(int steps, int max_terms, bit wrap, int neg_pct, bit random_masks,
                           bit random_windows, int gap_pct, bit garbage);
    step_terms terms;
    logic [NPU_ROWS-1:0] row_mask;
    logic [NPU_COLS-1:0] col_mask;
    row_mask = '1;
    col_mask = '1;
    if (random_masks && $urandom_range(0, 1) == 1) begin
      row_mask = '1 >> $urandom_range(0, NPU_ROWS - 1);
      col_mask = '1 >> $urandom_range(0, NPU_COLS - 1);
      if ($urandom_range(0, 3) == 0) row_mask = 8'($urandom());
      if ($urandom_range(0, 3) == 0) col_mask = 8'($urandom());
    end
    for (int step = 0; step < steps; step++) begin
      terms = new();
      terms.fill(max_terms, wrap, neg_pct);
      emit_step(terms, step == 0, step == steps - 1, row_mask, col_mask, 1'b0, random_windows,
                gap_pct, garbage, $urandom_range(1, 6));
    end
    ack_delay.push_back($urandom_range(0, 1) ? $urandom_range(0, 3) : $urandom_range(4, 60));
  endtask

  // Add one cycle's products to the model
  function automatic void model_cycle(cycle_t entry);
    for (int index = 0; index < PES * NPU_LANES; index++) begin
      int row;
      int col;
      int lane;
      int col_index;
      int row_index;
      row       = index / (NPU_COLS * NPU_LANES);
      col       = (index / NPU_LANES) % NPU_COLS;
      lane      = index % NPU_LANES;
      col_index = col * NPU_LANES + lane;
      row_index = row * NPU_LANES + lane;
      if (entry.row_mask[row] && entry.col_mask[col] && entry.col_valid[col_index]
          && entry.row_valid[row_index]) begin
        int exponent;
        longint value;
        exponent = int'(entry.col_exp[col_index*NPU_EXP_W+:NPU_EXP_W])
            + int'(entry.row_exp[row_index*NPU_EXP_W+:NPU_EXP_W]);
        value = longint'(1) << exponent;
        if (entry.col_sign[col_index] ^ entry.row_sign[row_index]) value = -value;
        model_acc[index/NPU_LANES][entry.acc] += NPU_ACC_W'(value);
        model_wide[index/NPU_LANES][entry.acc] += value;
      end
    end
  endfunction

  // Close the model's pass and queue its drain
  function automatic void model_last();
    drain_t item;
    bit wrapped;
    wrapped = 1'b0;
    for (int word = 0; word < PES * 2; word++) begin
      int pe;
      int acc;
      pe = word / 2;
      acc = word % 2;
      item.data[word*NPU_ACC_W+:NPU_ACC_W] = model_acc[pe][acc];
      if (model_wide[pe][acc] >= (longint'(1) << 32) || model_wide[pe][acc] < -(longint'(1) << 32))
        wrapped = 1'b1;
      model_acc[pe][acc]  = '0;
      model_wide[pe][acc] = 0;
    end
    if (wrapped) wrapped_passes++;
    item.due = cycle + DRAIN_LATENCY;
    expected.push_back(item);
  endfunction

  function automatic void model_reset();
    for (int word = 0; word < PES * 2; word++) begin
      model_acc[word/2][word%2]  = '0;
      model_wide[word/2][word%2] = 0;
    end
  endfunction

  // A pass end may go out once the drain it would overwrite is acknowledged by then
  function automatic bit last_allowed();
    if (passes_acked == passes_ended) return 1'b1;
    if (passes_acked == passes_ended - 1 && drain_seen && ack_cycle <= cycle + DRAIN_LATENCY - 1)
      return 1'b1;
    return 1'b0;
  endfunction

  // Take drains like the post-processor, acknowledging after a delay
  task automatic consume();
    if (ack_last && arr_drain_valid) copy_on_ack++;
    ack_last       = post_drain_ack;
    post_drain_ack = 1'b0;
    if (arr_drain_valid && !drain_seen) begin
      if (expected.size() == 0) begin
        fail("drain valid with no pass outstanding");
      end else begin
        drain_t item;
        item = expected.pop_front();
        if (cycle != item.due) fail($sformatf("drain arrived at %0d, due %0d", cycle, item.due));
        for (int word = 0; word < PES * 2; word++) begin
          int base;
          base = word * NPU_ACC_W;
          if (arr_drain_data[base+:NPU_ACC_W] !== item.data[base+:NPU_ACC_W])
            fail($sformatf(
                 "PE(%0d,%0d) acc%0d is %h, model %h",
                 word / 2 / NPU_COLS,
                 (word / 2) % NPU_COLS,
                 word % 2,
                 arr_drain_data[base+:NPU_ACC_W],
                 item.data[base+:NPU_ACC_W]
                 ));
        end
        passes_checked++;
      end
      drain_seen = 1'b1;
      ack_cycle  = cycle + ((ack_delay.size() > 0) ? ack_delay.pop_front() : 0);
    end
    if (drain_seen && cycle >= ack_cycle) begin
      post_drain_ack = 1'b1;
      drain_seen     = 1'b0;
      passes_acked++;
    end
  endtask

  // Present the next stream cycle if the credit rules allow it
  task automatic drive();
    cycle_t entry;
    bit ready;
    case (pwr_mode)
      0: regs_pwr_en = 1'b0;
      1: regs_pwr_en = 1'b1;
      default: if ($urandom_range(0, 15) == 0) regs_pwr_en = ~regs_pwr_en;
    endcase

    cmd_clear = 1'b0;
    if (clear_at >= 0 && drive_index >= clear_at) begin
      clear_at  = -1;
      cmd_clear = 1'b1;
      // Drop the rest of the pass in progress
      while (drive_index < stream.size() && !(stream[drive_index].valid && stream[drive_index].first))
      drive_index++;
      model_reset();
      expected.delete();
      passes_started = 0;
      passes_ended   = 0;
      passes_acked   = 0;
      drain_seen     = 1'b0;
      post_drain_ack = 1'b0;
      held.valid     = 1'b0;
      held.col_valid = '0;
      held.row_valid = '0;
      bus            = held;
      return;
    end

    ready = drive_index < stream.size();
    if (ready) begin
      entry = stream[drive_index];
      if (entry.valid && entry.first && (passes_started - passes_acked) > 1) ready = 1'b0;
      if (entry.valid && entry.last && !last_allowed()) ready = 1'b0;
    end

    if (ready) begin
      bus = entry;
      drive_index++;
      if (entry.valid) begin
        if (entry.first) passes_started++;
        model_cycle(entry);
        if (entry.last) begin
          passes_ended++;
          model_last();
        end
      end
      held = entry;
    end else begin
      bus           = held;
      bus.valid     = 1'b0;
      bus.col_valid = '0;
      bus.row_valid = '0;
      bus.flush     = 1'b0;
      bus.last      = 1'b0;
    end
  endtask

  // Run the queued stream to its end and wait for every drain
  task automatic run_stream(string name, int mode, int clear_index);
    longint start;
    start          = cycle;
    pwr_mode       = mode;
    clear_at       = clear_index;
    drive_index    = 0;
    passes_checked = 0;
    $display("[%0d] %s: %0d stream cycles, %0d passes", cycle, name, stream.size(),
             ack_delay.size());
    while (drive_index < stream.size() || expected.size() > 0 || drain_seen) begin
      @(negedge clk);
      consume();
      drive();
    end
    repeat (8) begin
      @(negedge clk);
      consume();
      drive();
    end
    if (arr_drain_valid) fail("drain valid after the stream ended");
    $display("[%0d] %s: %0d drains checked in %0d cycles, %0d errors so far", cycle, name,
             passes_checked, cycle - start, errors);
    stream.delete();
    ack_delay.delete();
  endtask

  task automatic reset_dut();
    rst_n          = 1'b0;
    cmd_clear      = 1'b0;
    regs_pwr_en    = 1'b0;
    post_drain_ack = 1'b0;
    held           = '0;
    bus            = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Build a pair of streams that differ only in zeroed activations
  task automatic emit_toggle_stream(bit use_zero, int steps);
    step_terms terms;
    for (int step = 0; step < steps; step++) begin
      terms = new();
      terms.fill_int8(50);
      emit_step(terms, step % 8 == 0, step % 8 == 7, '1, '1, use_zero, 1'b0, 0, 1'b0,
                NPU_TERMS_INT8);
      if (step % 8 == 7) ack_delay.push_back(2);
    end
  endtask

  // One row per test phase
  typedef struct {
    string name;
    int    passes;
    int    min_steps;
    int    max_steps;
    bit    wrap;
    int    neg_pct;
    bit    random_masks;
    bit    random_windows;
    int    gap_pct;
    bit    garbage;
    int    pwr;
    int    clear_index;
    int    seed;
    int    toggles;
  } phase_t;

  localparam int PHASES = 8;

  initial begin
    phase_t phases[PHASES];
    longint pe_total[2];
    longint drain_total[2];
    real pe_ratio;
    real all_ratio;

    // verilog_format: off
    //           name                             pass min max wrap neg mask win gap junk pwr clear seed toggles
    phases[0] = '{"random, gating on",             24,  1,  6,  0,  50,  1,  1,  15,  1,   1,  -1,   1,   0};
    phases[1] = '{"random again, gating off",      24,  1,  6,  0,  50,  1,  1,  15,  1,   0,  -1,   1,   0};
    phases[2] = '{"back to back, gating toggled",  24,  1,  3,  0,  50,  1,  0,   0,  0,   2,  -1,   2,   0};
    phases[3] = '{"wrap",                           6, 12, 12,  1,  10,  0,  1,   0,  0,   1,  -1,   3,   0};
    phases[4] = '{"clear mid-pass",                10,  2,  5,  0,  50,  1,  1,  10,  1,   1,  60,   4,   0};
    phases[5] = '{"after clear",                    4,  3,  3,  0,  50,  1,  1,  10,  1,   1,  -1,   5,   0};
    phases[6] = '{"toggles, dense",                12,  8,  8,  0,   0,  0,  0,   0,  0,   1,  -1,   6,   1};
    phases[7] = '{"toggles, half zero",            12,  8,  8,  0,   0,  0,  0,   0,  0,   1,  -1,   6,   2};
    // verilog_format: on

    cycle          = 0;
    errors         = 0;
    count_toggles  = 1'b0;
    count_gates    = 1'b0;
    ack_last       = 1'b0;
    drain_seen     = 1'b0;
    passes_started = 0;
    passes_ended   = 0;
    passes_acked   = 0;
    clear_at       = -1;
    model_reset();
    reset_dut();

    foreach (phases[index]) begin
      phase_t phase;
      phase = phases[index];
      void'($urandom(phase.seed));
      wrapped_passes = 0;

      // Build the stream
      if (phase.toggles > 0) begin
        emit_toggle_stream(phase.toggles == 2, phase.passes * phase.min_steps);
      end else begin
        for (int pass = 0; pass < phase.passes; pass++) begin
          emit_pass($urandom_range(phase.min_steps, phase.max_steps), MAX_TERMS, phase.wrap,
                    phase.neg_pct, phase.random_masks, phase.random_windows, phase.gap_pct,
                    phase.garbage);
        end
      end

      // Run it against the model
      lane_toggles  = 0;
      hist_toggles  = 0;
      tree_toggles  = 0;
      acc_toggles   = 0;
      drain_toggles = 0;
      count_toggles = phase.toggles > 0;
      count_gates   = 1'b1;
      pe_cycles     = 0;
      pe_clocked    = 0;
      copy_on_ack   = 0;
      run_stream(phase.name, phase.pwr, phase.clear_index);
      count_toggles = 1'b0;
      count_gates   = 1'b0;
      $display("[%0d] %s: PE clocks ran in %0.1f%% of PE cycles, %0d copies met an acknowledge",
               cycle, phase.name, 100.0 * real'(pe_clocked) / real'(pe_cycles), copy_on_ack);

      if (phase.wrap) begin
        $display("[%0d] %s: %0d of %0d passes went past 32 bits", cycle, phase.name,
                 wrapped_passes, phase.passes);
        if (wrapped_passes == 0) fail("no pass wrapped its accumulators");
      end
      if (phase.toggles > 0) begin
        pe_total[phase.toggles-1] = lane_toggles + hist_toggles + tree_toggles + acc_toggles;
        drain_total[phase.toggles-1] = drain_toggles;
        $display("[%0d] %s: lane %0d, histogram %0d, tree %0d, accumulator %0d, drain %0d", cycle,
                 phase.name, lane_toggles, hist_toggles, tree_toggles, acc_toggles, drain_toggles);
      end
    end

    // Compare toggle counts
    pe_ratio  = real'(pe_total[1]) / real'(pe_total[0]);
    all_ratio = real'(pe_total[1] + drain_total[1]) / real'(pe_total[0] + drain_total[0]);
    $display("[%0d] toggles: PE registers dense %0d, half zero %0d, ratio %.3f", cycle,
             pe_total[0], pe_total[1], pe_ratio);
    $display("[%0d] toggles: with drain registers dense %0d, half zero %0d, ratio %.3f", cycle,
             pe_total[0] + drain_total[0], pe_total[1] + drain_total[1], all_ratio);
    if (pe_ratio > TOGGLE_TARGET)
      fail($sformatf("toggle ratio %.3f above %.2f", pe_ratio, TOGGLE_TARGET));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
