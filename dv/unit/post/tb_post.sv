// Post-processor unit testbench

module tb_post;

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHANNELS = NPU_ROWS;
  localparam integer PIXELS = NPU_COLS * 2;
  localparam integer BANKS = SPAD_ACT_BANKS;
  localparam integer SLOTS = SPAD_ACT_SLOTS;
  localparam integer MAX_PASSES = 2048;
  localparam integer PASS_FIELDS = 24;
  localparam integer PASS_BLOCK = PASS_FIELDS + 2 * CHANNELS + CHANNELS * PIXELS;
  localparam integer EXP_WORDS = 32;
  localparam integer EXP_BLOCK = 1 + 4 * EXP_WORDS;
  localparam integer WATCHDOG = 200_000;
  localparam integer CLAIM_RELEASE_CYCLE = 120;
  localparam integer FULL_RELEASE_CYCLE = 300;
  localparam integer FLUSH_PASS = 400;
  localparam integer FLUSH_CYCLES = 400;
  localparam integer FLUSH_GRACE = 40;
  localparam integer R4_WORDS = 9 + 9 * 3;

  // Pass block fields as the generator writes them
  localparam integer F_OUT16 = 0;
  localparam integer F_RELU = 1;
  localparam integer F_POOL = 2;
  localparam integer F_OUT_S2 = 3;
  localparam integer F_NG = 4;
  localparam integer F_RW = 5;
  localparam integer F_OUT_W = 6;
  localparam integer F_OUT_H = 7;
  localparam integer F_OUT_C = 8;
  localparam integer F_WPP = 9;
  localparam integer F_Y = 10;
  localparam integer F_X0 = 11;
  localparam integer F_NROWS = 12;
  localparam integer F_NCOLS = 13;
  localparam integer F_F0 = 14;
  localparam integer F_NF = 15;
  localparam integer F_SLOT = 16;
  localparam integer F_TICKET = 17;
  localparam integer F_CLAIM = 18;
  localparam integer F_FILL = 19;
  localparam integer F_ROW0 = 20;
  localparam integer F_TAG = 21;
  localparam integer F_LAYER_LAST = 22;
  localparam integer F_KIND = 23;
  localparam integer F_PARAMS = PASS_FIELDS;
  localparam integer F_ACC = PASS_FIELDS + 2 * CHANNELS;

  localparam integer KIND_R1 = 2;
  localparam integer KIND_R4 = 3;

  reg clk;
  reg rst_n;
  reg cmd_flush;
  reg cmd_clear;
  wire post_idle;
  reg opf_pass_valid;
  reg [PASS_W-1:0] opf_pass;
  wire post_pass_ready;
  reg arr_drain_valid;
  reg [NPU_DRAIN_W-1:0] arr_drain_data;
  wire post_drain_ack;
  wire [BANKS-1:0] post_wr_valid;
  wire [BANKS*SPAD_ACT_AW-1:0] post_wr_addr;
  wire [BANKS*SPAD_WORD_W-1:0] post_wr_data;
  reg [BANKS-1:0] spad_post_wr_ready;
  reg [BANKS-1:0] spad_post_wr_done;
  wire [SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  wire [SLOTS-1:0] tok_act_full;
  wire [SLOTS-1:0] post_act_fill;
  wire [SLOTS*POST_ROWS_W-1:0] post_act_rows;
  wire post_layer_done;
  wire [NPU_TAG_W-1:0] post_layer_done_tag;
  wire post_stat_wait_slot;

  wf_post dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_flush          (cmd_flush),
      .cmd_clear          (cmd_clear),
      .post_idle          (post_idle),
      .opf_pass_valid     (opf_pass_valid),
      .opf_pass           (opf_pass),
      .post_pass_ready    (post_pass_ready),
      .arr_drain_valid    (arr_drain_valid),
      .arr_drain_data     (arr_drain_data),
      .post_drain_ack     (post_drain_ack),
      .post_wr_valid      (post_wr_valid),
      .post_wr_addr       (post_wr_addr),
      .post_wr_data       (post_wr_data),
      .spad_post_wr_ready (spad_post_wr_ready),
      .spad_post_wr_done  (spad_post_wr_done),
      .tok_act_use        (tok_act_use),
      .tok_act_full       (tok_act_full),
      .post_act_fill      (post_act_fill),
      .post_act_rows      (post_act_rows),
      .post_layer_done    (post_layer_done),
      .post_layer_done_tag(post_layer_done_tag),
      .post_stat_wait_slot(post_stat_wait_slot)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer cycle;

  // Test vectors
  reg [31:0] pass_mem[0:MAX_PASSES*PASS_BLOCK-1];
  reg [31:0] exp_mem[0:MAX_PASSES*EXP_BLOCK-1];
  reg [31:0] count_mem[0:2];
  integer main_passes;
  integer extra_passes;
  integer numeric_triples;
  integer bank_prefix[0:MAX_PASSES-1][0:BANKS-1];

  function automatic [31:0] field(input integer pass, input integer index);
    field = pass_mem[pass*PASS_BLOCK+index];
  endfunction

  function automatic bit whole_pass(input integer pass);
    whole_pass = field(pass, F_NCOLS) == 8 && field(pass, F_NROWS) == 2 && field(pass, F_NF) == 8;
  endfunction

  function automatic integer exp_count(input integer pass);
    exp_count = exp_mem[pass*EXP_BLOCK];
  endfunction

  function automatic [PASS_W-1:0] build_record(input integer pass);
    reg [PASS_W-1:0] record;
    integer row;
    record = {PASS_W{1'b0}};
    record[PASS_OUT16_LSB] = field(pass, F_OUT16) != 0;
    record[PASS_RELU_LSB] = field(pass, F_RELU) != 0;
    record[PASS_POOL_LSB] = field(pass, F_POOL) != 0;
    record[PASS_OUT_S2_LSB] = field(pass, F_OUT_S2) != 0;
    record[PASS_OUT_NG_LSB+:PASS_OUT_NG_W] = PASS_OUT_NG_W'(field(pass, F_NG));
    record[PASS_OUT_WPP_LSB+:PASS_OUT_WPP_W] = PASS_OUT_WPP_W'(field(pass, F_WPP));
    record[PASS_OUT_RW_LSB+:PASS_OUT_RW_W] = PASS_OUT_RW_W'(field(pass, F_RW));
    record[PASS_OUT_W_LSB+:PASS_OUT_W_W] = PASS_OUT_W_W'(field(pass, F_OUT_W));
    record[PASS_OUT_H_LSB+:PASS_OUT_H_W] = PASS_OUT_H_W'(field(pass, F_OUT_H));
    record[PASS_OUT_C_LSB+:PASS_OUT_C_W] = PASS_OUT_C_W'(field(pass, F_OUT_C));
    record[PASS_Y_LSB+:PASS_Y_W] = PASS_Y_W'(field(pass, F_Y));
    record[PASS_X0_LSB+:PASS_X0_W] = PASS_X0_W'(field(pass, F_X0));
    record[PASS_NROWS_LSB+:PASS_NROWS_W] = PASS_NROWS_W'(field(pass, F_NROWS));
    record[PASS_NCOLS_LSB+:PASS_NCOLS_W] = PASS_NCOLS_W'(field(pass, F_NCOLS));
    record[PASS_F0_LSB+:PASS_F0_W] = PASS_F0_W'(field(pass, F_F0));
    record[PASS_NF_LSB+:PASS_NF_W] = PASS_NF_W'(field(pass, F_NF));
    record[PASS_OUT_SLOT_LSB+:PASS_OUT_SLOT_W] = PASS_OUT_SLOT_W'(field(pass, F_SLOT));
    record[PASS_OUT_TICKET_LSB+:PASS_OUT_TICKET_W] = PASS_OUT_TICKET_W'(field(pass, F_TICKET));
    record[PASS_CLAIM_LSB] = field(pass, F_CLAIM) != 0;
    record[PASS_FILL_LSB] = field(pass, F_FILL) != 0;
    record[PASS_OUT_ROW0_LSB+:PASS_OUT_ROW0_W] = PASS_OUT_ROW0_W'(field(pass, F_ROW0));
    record[PASS_TAG_LSB+:PASS_TAG_W] = PASS_TAG_W'(field(pass, F_TAG));
    record[PASS_LAYER_LAST_LSB] = field(pass, F_LAYER_LAST) != 0;
    for (row = 0; row < CHANNELS; row = row + 1) begin
      record[PASS_PARAMS_LSB+row*64+:32] = field(pass, F_PARAMS + 2 * row);
      record[PASS_PARAMS_LSB+row*64+32+:32] = field(pass, F_PARAMS + 2 * row + 1);
    end
    build_record = record;
  endfunction

  function automatic [NPU_DRAIN_W-1:0] build_drain(input integer pass);
    reg [NPU_DRAIN_W-1:0] drain;
    integer index;
    for (index = 0; index < CHANNELS * PIXELS; index = index + 1)
    drain[index*32+:32] = field(pass, F_ACC + index);
    build_drain = drain;
  endfunction

  // Step one random stream
  // Every decision draws from its own xorshift state rather than the shared
  // $urandom generator, because the simulator may reorder independent
  // statements of one process and change the order of shared draws.
  function automatic [31:0] next_random(input [31:0] state);
    reg [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    next_random = value ^ (value << 5);
  endfunction

  function automatic [31:0] stream_seed(input integer seed, input integer stream);
    stream_seed = next_random(next_random((seed * 32'h9e3779b9) ^ (stream * 32'h85ebca6b) | 32'h1));
  endfunction

  task automatic garbage_drain(inout [31:0] state, output [NPU_DRAIN_W-1:0] drain);
    integer index;
    for (index = 0; index < CHANNELS * PIXELS; index = index + 1) begin
      state = next_random(state);
      drain[index*32+:32] = state;
    end
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $finish;
  endtask

  // Bench state and counters
  integer rec_limit;
  integer rec_sent;
  integer drain_limit;
  integer drain_next;
  integer drain_wait;
  integer acks;
  integer cur_pass;
  integer pass_written[0:MAX_PASSES-1];
  bit word_hit[0:MAX_PASSES-1][0:EXP_WORDS-1];
  integer written_total;
  integer bank_written[0:BANKS-1];
  integer bank_done[0:BANKS-1];
  integer bank_pending[0:BANKS-1];
  integer fill_next;
  integer fills;
  integer layer_next;
  integer rows_next;
  integer row_pulses;
  integer rows_expected;
  integer layer_dones;
  integer ready_percent;
  integer done_percent;
  integer first_write[0:MAX_PASSES-1];
  integer last_write[0:MAX_PASSES-1];
  integer rate_passes;
  integer release_timer[0:SLOTS-1];
  integer wait_cycles;
  integer r1_checks;
  integer r4_words;
  integer stride2_words;
  integer pool_words;
  integer int16_words;
  integer relu_passes;
  integer partial_passes;
  integer stall_cycles;
  reg [31:0] rng_record;
  reg [31:0] rng_drain;
  reg [31:0] rng_garbage;
  reg [31:0] rng_release;
  reg [31:0] rng_phase;
  reg [31:0] rng_ready[0:BANKS-1];
  reg [31:0] rng_done[0:BANKS-1];
  reg [NPU_DRAIN_W-1:0] garbage;
  reg [SPAD_TICKET_W-1:0] tok_use[0:SLOTS-1];
  reg tok_full[0:SLOTS-1];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_token
      assign tok_act_use[slot_index*SPAD_TICKET_W+:SPAD_TICKET_W] = tok_use[slot_index];
      assign tok_act_full[slot_index] = tok_full[slot_index];
    end
  endgenerate

  // Check one written word against the oldest open pass
  task automatic check_write(input integer bank, input integer addr, input [63:0] data);
    integer pass;
    integer base;
    integer slot;
    integer k;
    integer found;
    reg [63:0] expected;
    reg signed [15:0] lane;
    while (cur_pass < main_passes && pass_written[cur_pass] == exp_count(
        cur_pass
    ))
      cur_pass = cur_pass + 1;
    if (cur_pass >= main_passes)
      fail($sformatf("write after the last pass, bank %0d addr %0d", bank, addr));
    pass = cur_pass;
    slot = field(pass, F_SLOT);
    if (tok_use[slot] != field(pass, F_TICKET) || tok_full[slot])
      fail($sformatf("pass %0d wrote slot %0d without its claim", pass, slot));
    base  = pass * EXP_BLOCK + 1;
    found = -1;
    for (k = 0; k < exp_count(pass); k = k + 1) begin
      if (found < 0 && !word_hit[pass][k] && exp_mem[base+4*k] == bank && exp_mem[base+4*k+1] == addr)
        found = k;
    end
    if (found < 0)
      fail($sformatf(
           "pass %0d wrote bank %0d addr %0d, not expected or written twice", pass, bank, addr));
    expected = {exp_mem[base+4*found+3], exp_mem[base+4*found+2]};
    if (data !== expected)
      fail($sformatf(
           "pass %0d bank %0d addr %0d data %h, expected %h", pass, bank, addr, data, expected));
    word_hit[pass][found] = 1'b1;
    if (pass_written[pass] == 0) first_write[pass] = cycle;
    last_write[pass] = cycle;
    pass_written[pass] = pass_written[pass] + 1;
    written_total = written_total + 1;
    bank_written[bank] = bank_written[bank] + 1;
    if (field(pass, F_OUT_S2) != 0) stride2_words = stride2_words + 1;
    if (field(pass, F_POOL) != 0) pool_words = pool_words + 1;
    if (field(pass, F_OUT16) != 0) int16_words = int16_words + 1;
    if (field(pass, F_KIND) == KIND_R4) r4_words = r4_words + 1;

    // The review cases give 2, 42, -2 and -42 on the first four channels
    if (field(pass, F_KIND) == KIND_R1 && found == 0) begin
      lane = data[15:0];
      if (lane != 16'sd2) fail($sformatf("R1 scale 0x3F555556 with 3 gave %0d", lane));
      lane = data[31:16];
      if (lane != 16'sd42) fail($sformatf("R1 scale 14850953 x 2^-32 with 12002 gave %0d", lane));
      lane = data[47:32];
      if (lane != -16'sd2) fail($sformatf("R1 negative case gave %0d", lane));
      lane = data[63:48];
      if (lane != -16'sd42) fail($sformatf("R1 negative case gave %0d", lane));
      r1_checks = r1_checks + 1;
      $display("[%0d] R1 cases give 2, 42, -2, -42", cycle);
    end
  endtask

  // Find the pass a fill or layer pulse belongs to
  function automatic integer next_marked(input integer from, input integer index);
    integer pass;
    next_marked = -1;
    for (pass = from; pass < main_passes && next_marked < 0; pass = pass + 1)
    if (field(pass, index) != 0) next_marked = pass;
  endfunction

  // Stored rows a pass completes: the last column block of the last filter
  // group completes its row pair, which pools to one row or to none
  function automatic integer pass_rows(input integer pass);
    pass_rows = 0;
    if (field(pass, F_F0) + field(pass, F_NF) == field(pass, F_OUT_C) &&
        field(pass, F_X0) + field(pass, F_NCOLS) >= field(pass, F_OUT_W))
      pass_rows = field(pass, F_POOL) != 0 ? (field(pass, F_NROWS) == 2 ? 1 : 0) :
          field(pass, F_NROWS);
  endfunction

  function automatic integer next_rows(input integer from);
    integer pass;
    next_rows = -1;
    for (pass = from; pass < main_passes && next_rows < 0; pass = pass + 1)
    if (pass_rows(pass) != 0) next_rows = pass;
  endfunction

  task automatic check_done_through(input integer pass, input string what);
    integer bank;
    for (bank = 0; bank < BANKS; bank = bank + 1)
      if (bank_done[bank] < bank_prefix[pass][bank])
        fail($sformatf("%s for pass %0d before bank %0d finished its writes", what, pass, bank));
  endtask

  // Model the drain, queues and tokens
  integer bank;
  integer slot;
  integer pass;

  always @(posedge clk) begin
    if (!rst_n) begin
      opf_pass_valid     <= 1'b0;
      opf_pass           <= {PASS_W{1'b0}};
      arr_drain_valid    <= 1'b0;
      arr_drain_data     <= {NPU_DRAIN_W{1'b0}};
      spad_post_wr_ready <= {BANKS{1'b0}};
      spad_post_wr_done  <= {BANKS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        tok_use[slot]  <= {SPAD_TICKET_W{1'b0}};
        tok_full[slot] <= (slot == 0);
        release_timer[slot] = -1;
      end
    end else begin
      cycle = cycle + 1;
      if (cycle > WATCHDOG) fail("watchdog expired");

      // Offer pass records
      rng_record = next_random(rng_record);
      if (opf_pass_valid && post_pass_ready) begin
        opf_pass_valid <= 1'b0;
        rec_sent = rec_sent + 1;
      end
      if ((!opf_pass_valid || post_pass_ready) && rec_sent < rec_limit && (rng_record % 4 != 0)) begin
        opf_pass       <= build_record(rec_sent);
        opf_pass_valid <= 1'b1;
      end

      // Present drains
      // Data is scrambled once acknowledged, so a late read shows up as a
      // wrong word.
      rng_drain = next_random(rng_drain);
      if (post_drain_ack) begin
        if (!arr_drain_valid) fail("drain acknowledged while not valid");
        acks = acks + 1;
        if (acks % 100 == 0)
          $display("[%0d] %0d passes acknowledged, %0d words checked", cycle, acks, written_total);
        drain_wait = rng_drain % 4;
        if (drain_wait == 0 && drain_next < drain_limit) begin
          arr_drain_data <= build_drain(drain_next);
          drain_next = drain_next + 1;
        end else begin
          garbage_drain(rng_garbage, garbage);
          arr_drain_valid <= 1'b0;
          arr_drain_data  <= garbage;
        end
      end else if (!arr_drain_valid && drain_next < drain_limit) begin
        if (drain_wait > 0) drain_wait = drain_wait - 1;
        else begin
          arr_drain_valid <= 1'b1;
          arr_drain_data  <= build_drain(drain_next);
          drain_next = drain_next + 1;
        end
      end

      // Check completion pulses
      rng_release = next_random(rng_release);
      if (post_act_fill != 0) begin
        pass = next_marked(fill_next, F_FILL);
        if (pass < 0) fail("fill pulse with no fill pass left");
        slot = field(pass, F_SLOT);
        if (post_act_fill != (1 << slot))
          fail($sformatf("fill pulse %b for slot %0d", post_act_fill, slot));
        if (pass_written[pass] != exp_count(pass))
          fail($sformatf("fill for pass %0d before its writes", pass));
        check_done_through(pass, "fill");
        tok_full[slot] <= 1'b1;
        release_timer[slot] = 5 + rng_release % 40;
        fill_next = pass + 1;
        fills = fills + 1;
      end
      if (post_act_rows != 0) begin
        pass = next_rows(rows_next);
        if (pass < 0) fail("stored-row pulse with no row pair left");
        slot = field(pass, F_SLOT);
        if (post_act_rows != (pass_rows(pass) << (slot * POST_ROWS_W)))
          fail($sformatf("stored-row pulse %b for pass %0d, slot %0d, %0d rows", post_act_rows,
                         pass, slot, pass_rows(pass)));
        if (pass_written[pass] != exp_count(pass))
          fail($sformatf("stored rows for pass %0d before its writes", pass));
        check_done_through(pass, "stored rows");
        rows_next  = pass + 1;
        row_pulses = row_pulses + 1;
      end
      if (post_layer_done) begin
        pass = next_marked(layer_next, F_LAYER_LAST);
        if (pass < 0) fail("layer done with no layer left");
        if (post_layer_done_tag != NPU_TAG_W'(field(pass, F_TAG)))
          fail($sformatf("layer done tag %0d, expected %0d", post_layer_done_tag, field(pass, F_TAG)
               ));
        if (pass_written[pass] != exp_count(pass))
          fail($sformatf("layer done for pass %0d before its writes", pass));
        check_done_through(pass, "layer done");
        layer_next  = pass + 1;
        layer_dones = layer_dones + 1;
      end

      // Release filled slots
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (release_timer[slot] == 0) begin
          tok_full[slot] <= 1'b0;
          tok_use[slot]  <= tok_use[slot] + 1'b1;
        end
        if (release_timer[slot] >= 0) release_timer[slot] = release_timer[slot] - 1;
      end
      if (cycle == CLAIM_RELEASE_CYCLE) tok_use[3] <= 3'd1;
      if (cycle == FULL_RELEASE_CYCLE) tok_full[0] <= 1'b0;

      // Accept and retire writes
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        rng_ready[bank] = next_random(rng_ready[bank]);
        rng_done[bank]  = next_random(rng_done[bank]);
        if (spad_post_wr_done[bank]) bank_done[bank] = bank_done[bank] + 1;
        if (post_wr_valid[bank] && spad_post_wr_ready[bank]) begin
          check_write(bank, post_wr_addr[bank*SPAD_ACT_AW+:SPAD_ACT_AW],
                      post_wr_data[bank*SPAD_WORD_W+:SPAD_WORD_W]);
          bank_pending[bank] = bank_pending[bank] + 1;
        end
        if (post_wr_valid[bank] && !spad_post_wr_ready[bank]) stall_cycles = stall_cycles + 1;
        if (bank_pending[bank] > 0 && (rng_done[bank] % 100 < done_percent)) begin
          spad_post_wr_done[bank] <= 1'b1;
          bank_pending[bank] = bank_pending[bank] - 1;
        end else begin
          spad_post_wr_done[bank] <= 1'b0;
        end
        spad_post_wr_ready[bank] <= ((rng_ready[bank] % 100) < ready_percent) && (bank_pending[bank] < SPAD_WQ_DEPTH);
      end

      // Check the idle flag
      if (post_idle) begin
        for (bank = 0; bank < BANKS; bank = bank + 1)
        if (bank_pending[bank] != 0 || spad_post_wr_done[bank])
          fail($sformatf("idle with writes outstanding on bank %0d", bank));
      end
      if (post_stat_wait_slot) wait_cycles = wait_cycles + 1;
      if (post_stat_wait_slot && !arr_drain_valid) fail("slot wait reported without a drain");
    end
  end

  // Run the test sequence
  integer index;
  integer pass_index;
  integer bank_index;
  integer status;
  integer vector_seed;
  integer duration;
  integer expected_words;
  integer acks_before;
  integer fills_expected;
  integer layers_expected;
  string  generator;

  initial begin
    rst_n = 1'b0;
    cmd_flush = 1'b0;
    cmd_clear = 1'b0;
    cycle = 0;
    rec_limit = 0;
    rec_sent = 0;
    drain_limit = 0;
    drain_next = 0;
    drain_wait = 0;
    acks = 0;
    cur_pass = 0;
    written_total = 0;
    fill_next = 0;
    fills = 0;
    layer_next = 0;
    rows_next = 0;
    row_pulses = 0;
    layer_dones = 0;
    ready_percent = 100;
    done_percent = 100;
    rate_passes = 0;
    wait_cycles = 0;
    r1_checks = 0;
    r4_words = 0;
    stride2_words = 0;
    pool_words = 0;
    int16_words = 0;
    relu_passes = 0;
    partial_passes = 0;
    stall_cycles = 0;
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      bank_written[bank_index] = 0;
      bank_done[bank_index] = 0;
      bank_pending[bank_index] = 0;
    end

    // Generate vectors with NumPy
    // The make rule changes into the build folder before it starts the
    // simulation, so OLDPWD names the repository root.
    if (!$value$plusargs("post_gen=%s", generator)) generator = "$OLDPWD/dv/unit/post/gen_post.py";
    $display("[0] generating vectors with %s", generator);
    if (!$value$plusargs("post_seed=%d", vector_seed)) vector_seed = 1;
    rng_record  = stream_seed(vector_seed, 0);
    rng_drain   = stream_seed(vector_seed, 1);
    rng_garbage = stream_seed(vector_seed, 2);
    rng_release = stream_seed(vector_seed, 3);
    rng_phase   = stream_seed(vector_seed, 4);
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      rng_ready[bank_index] = stream_seed(vector_seed, 8 + bank_index);
      rng_done[bank_index]  = stream_seed(vector_seed, 16 + bank_index);
    end
    status = $system($sformatf("python3 %s --seed %0d .", generator, vector_seed));
    if (status != 0) fail("vector generator failed");
    count_mem[0] = 0;
    $readmemh("post_count.hex", count_mem);
    main_passes = count_mem[0];
    extra_passes = count_mem[1];
    numeric_triples = count_mem[2];
    if (main_passes == 0 || main_passes + extra_passes > MAX_PASSES) fail("bad vector count");
    $readmemh("post_pass.hex", pass_mem, 0, (main_passes + extra_passes) * PASS_BLOCK - 1);
    $readmemh("post_exp.hex", exp_mem, 0, (main_passes + extra_passes) * EXP_BLOCK - 1);
    for (pass_index = 0; pass_index < main_passes; pass_index = pass_index + 1) begin
      pass_written[pass_index] = 0;
      for (index = 0; index < EXP_WORDS; index = index + 1) word_hit[pass_index][index] = 1'b0;
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
        if (pass_index == 0) bank_prefix[pass_index][bank_index] = 0;
        else bank_prefix[pass_index][bank_index] = bank_prefix[pass_index-1][bank_index];
      end
      for (index = 0; index < exp_count(pass_index); index = index + 1) begin
        bank_index = exp_mem[pass_index*EXP_BLOCK+1+4*index];
        bank_prefix[pass_index][bank_index] = bank_prefix[pass_index][bank_index] + 1;
      end
      if (field(pass_index, F_RELU) != 0) relu_passes = relu_passes + 1;
      if (!whole_pass(pass_index)) partial_passes = partial_passes + 1;
    end
    $display("[0] %0d passes, %0d numeric triples, %0d partial, %0d with ReLU", main_passes,
             numeric_triples, partial_passes, relu_passes);

    // Drive and sample on the falling edge
    // The bench model runs on the rising edge, so this sequence changes its
    // controls and reads its counters only between edges.
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    rec_limit <= main_passes;
    drain_limit <= main_passes;

    // Hold the first pass on its claim
    $display("[%0d] claim wait on slot 3", cycle);
    while (cycle < CLAIM_RELEASE_CYCLE - 1) @(negedge clk);
    if (written_total != 0 || acks != 0) fail("pass started before its slot claim");
    if (wait_cycles == 0) fail("slot wait never reported");

    // Hold the R1 pass on a full slot
    $display("[%0d] full wait on slot 0", cycle);
    while (cycle < FULL_RELEASE_CYCLE - 1) @(negedge clk);
    if (pass_written[1] != 0 || acks != 1) fail("R1 pass started while its slot was full");
    if (!post_stat_wait_slot) fail("slot wait not reported for a full slot");

    // Check one pixel per cycle
    // Passes before the flush see no backpressure.
    while (acks < FLUSH_PASS) @(negedge clk);
    for (pass_index = 2; pass_index < FLUSH_PASS - 2; pass_index = pass_index + 1) begin
      if (field(pass_index, F_POOL) == 0 && whole_pass(pass_index)) begin
        duration = last_write[pass_index] - first_write[pass_index] + 1;
        if (duration != PIXELS) fail($sformatf("pass %0d took %0d cycles", pass_index, duration));
        rate_passes = rate_passes + 1;
      end
    end
    $display("[%0d] %0d full passes wrote one pixel per cycle", cycle, rate_passes);

    // Hold back new passes with a flush
    $display("[%0d] flush for %0d cycles", cycle, FLUSH_CYCLES);
    cmd_flush <= 1'b1;
    repeat (FLUSH_GRACE) @(negedge clk);
    acks_before = acks;
    repeat (FLUSH_CYCLES - FLUSH_GRACE) begin
      @(negedge clk);
      if (acks != acks_before) fail("pass started during flush");
    end
    if (!post_idle) fail("not idle after flush");
    cmd_flush <= 1'b0;

    // Add backpressure and slow queues
    $display("[%0d] backpressure phases", cycle);
    done_percent <= 50;
    while (acks < main_passes) begin
      rng_phase = next_random(rng_phase);
      if (rng_phase % 3 == 0) ready_percent <= 100;
      else ready_percent <= 30 + (rng_phase >> 8) % 60;
      repeat (500) @(negedge clk);
    end
    ready_percent <= 100;
    fills_expected  = next_count(F_FILL);
    layers_expected = next_count(F_LAYER_LAST);
    while (!post_idle || fills != fills_expected || layer_dones != layers_expected) @(negedge clk);
    repeat (20) @(negedge clk);
    for (pass_index = 0; pass_index < main_passes; pass_index = pass_index + 1) begin
      expected_words = exp_count(pass_index);
      if (pass_written[pass_index] != expected_words)
        fail($sformatf(
             "pass %0d wrote %0d of %0d words", pass_index, pass_written[pass_index], expected_words
             ));
    end
    if (acks != main_passes) fail("drain acknowledge count differs from passes");
    rows_expected = 0;
    for (pass_index = 0; pass_index < main_passes; pass_index = pass_index + 1)
    if (pass_rows(pass_index) != 0) rows_expected = rows_expected + 1;
    if (row_pulses != rows_expected || rows_expected == 0)
      fail($sformatf("%0d stored-row pulses, expected %0d", row_pulses, rows_expected));
    if (r1_checks != 1) fail("R1 pass not seen");
    if (r4_words != R4_WORDS)
      fail($sformatf("R4 layers wrote %0d words, expected %0d", r4_words, R4_WORDS));

    // Drop queued records with a clear
    $display("[%0d] clear with %0d records queued", cycle, extra_passes);
    cmd_flush   <= 1'b1;
    rec_limit   <= main_passes + extra_passes;
    drain_limit <= main_passes + 1;
    @(negedge clk);
    while (rec_sent != rec_limit) @(negedge clk);
    repeat (30) @(negedge clk);
    if (acks != main_passes) fail("pass started during flush");
    if (!post_idle) fail("not idle with records queued under flush");
    cmd_clear <= 1'b1;
    @(negedge clk);
    cmd_clear <= 1'b0;
    cmd_flush <= 1'b0;
    repeat (100) @(negedge clk);
    if (acks != main_passes || post_wr_valid != 0) fail("record survived clear");
    if (!post_idle || !post_pass_ready) fail("not idle and ready after clear");

    $display("[%0d] %0d words checked (%0d INT16, %0d pooled, %0d with stride 2 layout)", cycle,
             written_total, int16_words, pool_words, stride2_words);
    $display("[%0d] %0d fills, %0d layer ends, %0d row pairs, %0d slot wait cycles, %0d stalled bank cycles",
             cycle, fills, layer_dones, row_pulses, wait_cycles, stall_cycles);
    $display("TEST PASSED");
    $finish;
  end

  function automatic integer next_count(input integer field_index);
    integer marked;
    next_count = 0;
    for (marked = 0; marked < main_passes; marked = marked + 1)
    if (field(marked, field_index) != 0) next_count = next_count + 1;
  endfunction

endmodule
