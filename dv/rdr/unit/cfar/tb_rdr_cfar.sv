// CFAR unit testbench

module tb_rdr_cfar;

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAX_DETS = RDR_MAP_MAX;
  localparam integer CASE_WATCHDOG = 200_000;
  localparam integer STRETCH_LOW = 2_000;
  localparam integer STRETCH_HIGH = 40;

  // Ready patterns, as gen.py writes them
  localparam integer READY_ALWAYS = 0;
  localparam integer READY_RANDOM = 1;
  localparam integer READY_STRETCH = 2;
  localparam integer READY_AFTER_DONE = 3;

  reg clk;
  reg rst_n;
  reg [RDR_DESC_W-1:0] seq_desc;
  reg seq_cfar_start;
  reg seq_clear;
  wire cfar_map_rd_valid;
  wire [RDR_MAP_ADDR_W-1:0] cfar_map_rd_addr;
  reg [RDR_LOG_W-1:0] pow_map_rd_data;
  wire cfar_det_valid;
  reg ang_det_ready;
  wire [RDR_RANGE_W-1:0] cfar_det_r;
  wire [RDR_DOPPLER_W-1:0] cfar_det_d;
  wire [RDR_LOG_W-1:0] cfar_det_power;
  wire [RDR_LOG_W-1:0] cfar_det_margin;
  wire [RDR_COUNT_W-1:0] cfar_found;
  wire cfar_done;
  wire cfar_busy;

  wf_rdr_cfar dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_desc         (seq_desc),
      .seq_cfar_start   (seq_cfar_start),
      .seq_clear        (seq_clear),
      .cfar_map_rd_valid(cfar_map_rd_valid),
      .cfar_map_rd_addr (cfar_map_rd_addr),
      .pow_map_rd_data  (pow_map_rd_data),
      .cfar_det_valid   (cfar_det_valid),
      .ang_det_ready    (ang_det_ready),
      .cfar_det_r       (cfar_det_r),
      .cfar_det_d       (cfar_det_d),
      .cfar_det_power   (cfar_det_power),
      .cfar_det_margin  (cfar_det_margin),
      .cfar_found       (cfar_found),
      .cfar_done        (cfar_done),
      .cfar_busy        (cfar_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Map memory model, latency 2
  reg [RDR_LOG_W-1:0] map_mem[0:RDR_MAP_MAX-1];
  reg map_rd_valid_s1;
  reg [RDR_MAP_ADDR_W-1:0] map_rd_addr_s1;
  integer map_cells;
  integer map_reads;
  integer tb_cycle;
  integer last_read_cycle;
  integer read_gaps;
  integer read_gap;
  integer done_gap;
  integer span;

  always @(posedge clk) begin
    map_rd_valid_s1 <= cfar_map_rd_valid;
    map_rd_addr_s1  <= cfar_map_rd_addr;
    if (map_rd_valid_s1) pow_map_rd_data <= map_mem[map_rd_addr_s1];
    tb_cycle = tb_cycle + 1;
    if (checking && cfar_done) done_gap = tb_cycle - last_read_cycle;
    if (rst_n && cfar_map_rd_valid) begin
      if (map_reads != 0 && tb_cycle != last_read_cycle + 1) begin
        read_gaps = read_gaps + 1;
        read_gap  = tb_cycle - last_read_cycle - 1;
      end
      last_read_cycle = tb_cycle;
      map_reads = map_reads + 1;
      if ({20'd0, cfar_map_rd_addr} >= map_cells) begin
        $display("ERROR: map read at %0d beyond the map of %0d cells", cfar_map_rd_addr, map_cells);
        errors = errors + 1;
      end
    end
  end

  // Expected results of the running case
  integer errors;
  integer exp_found;
  integer exp_count;
  integer exp_r[0:MAX_DETS-1];
  integer exp_d[0:MAX_DETS-1];
  integer exp_power[0:MAX_DETS-1];
  integer exp_margin[0:MAX_DETS-1];
  integer exp_flag_count;
  integer exp_reads;
  reg exp_flag[0:RDR_MAP_MAX-1];
  integer seen_count;
  integer done_count;
  integer ready_mode;
  reg checking;
  reg ready_random;
  integer stretch_count;

  // Pick the angle unit's ready pattern
  always @(posedge clk) begin
    ready_random  <= ($urandom % 2) == 0;
    stretch_count <= (stretch_count + 1) % (STRETCH_LOW + STRETCH_HIGH);
  end

  always @(*) begin
    case (ready_mode)
      READY_RANDOM: ang_det_ready = ready_random;
      READY_STRETCH: ang_det_ready = (stretch_count >= STRETCH_LOW);
      READY_AFTER_DONE: ang_det_ready = (done_count != 0);
      default: ang_det_ready = 1'b1;
    endcase
  end

  // Compare the detection stream in order
  always @(posedge clk) begin
    if (checking && cfar_det_valid && ang_det_ready) begin
      if (seen_count >= exp_count) begin
        $display("ERROR: extra detection r=%0d d=%0d power=%0d margin=%0d", cfar_det_r, cfar_det_d,
                 cfar_det_power, cfar_det_margin);
        errors = errors + 1;
      end else if ({24'd0, cfar_det_r} != exp_r[seen_count] ||
                   {26'd0, cfar_det_d} != exp_d[seen_count] ||
                   {16'd0, cfar_det_power} != exp_power[seen_count] ||
                   {16'd0, cfar_det_margin} != exp_margin[seen_count]) begin
        $display(
            "ERROR: detection %0d (r d L margin) expected %0d %0d %0d %0d, seen %0d %0d %0d %0d",
            seen_count, exp_r[seen_count], exp_d[seen_count], exp_power[seen_count],
            exp_margin[seen_count], cfar_det_r, cfar_det_d, cfar_det_power, cfar_det_margin);
        errors = errors + 1;
      end
      seen_count = seen_count + 1;
    end
    if (checking && cfar_done) done_count = done_count + 1;
  end

  // Case file
  integer file;
  integer status;
  integer case_total;
  integer case_index;
  reg [8*64-1:0] case_name;
  integer dir;
  integer mode;
  integer guard;
  integer tcode;
  integer thresh;
  integer peak;
  integer maxdet;
  integer log2rb;
  integer log2d;
  integer clear_at;
  integer value;
  integer index;
  integer pass_count;
  integer fail_count;
  integer case_errors;
  integer cycles;
  integer flag_word;
  integer flag_bit;
  string vectors;

  task automatic read_int(output integer result);
    status = $fscanf(file, "%d", result);
    if (status != 1) begin
      $display("ERROR: case file ends early");
      $finish;
    end
  endtask

  task automatic load_case();
    status = $fscanf(file, "%s", case_name);
    read_int(dir);
    read_int(mode);
    read_int(guard);
    read_int(tcode);
    read_int(thresh);
    read_int(peak);
    read_int(maxdet);
    read_int(log2rb);
    read_int(log2d);
    read_int(ready_mode);
    read_int(clear_at);
    map_cells = (1 << log2rb) << log2d;
    for (index = 0; index < map_cells; index = index + 1) begin
      read_int(value);
      map_mem[index] = value[RDR_LOG_W-1:0];
    end
    read_int(exp_flag_count);
    for (index = 0; index < exp_flag_count; index = index + 1) begin
      read_int(value);
      exp_flag[index] = value[0];
    end
    read_int(exp_found);
    read_int(exp_count);
    for (index = 0; index < exp_count; index = index + 1) begin
      read_int(exp_r[index]);
      read_int(exp_d[index]);
      read_int(exp_power[index]);
      read_int(exp_margin[index]);
    end
  endtask

  task automatic set_descriptor();
    seq_desc = {RDR_DESC_W{1'b0}};
    seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W] = log2d[RDR_LOG2_W-1:0];
    seq_desc[32*RDR_W_SHAPE+RDR_SHAPE_LOG2RB_LSB+:RDR_LOG2_W] = log2rb[RDR_LOG2_W-1:0];
    seq_desc[32*RDR_W_CFAR+RDR_CFAR_DIR_LSB+:2] = dir[1:0];
    seq_desc[32*RDR_W_CFAR+RDR_CFAR_MODE_LSB+:2] = mode[1:0];
    seq_desc[32*RDR_W_CFAR+RDR_CFAR_G_LSB+:RDR_CFAR_G_W] = guard[RDR_CFAR_G_W-1:0];
    seq_desc[32*RDR_W_CFAR+RDR_CFAR_TCODE_LSB+:2] = tcode[1:0];
    seq_desc[32*RDR_W_CFAR+RDR_CFAR_PEAK_BIT] = peak[0];
    seq_desc[32*RDR_W_MAP_LEVEL+RDR_LEVEL_THRESH_LSB+:RDR_LEVEL_W] = thresh[RDR_LEVEL_W-1:0];
    seq_desc[32*RDR_W_DET_MAX+:RDR_DET_MAX_W] = maxdet[RDR_DET_MAX_W-1:0];
    // Fill fields the unit must ignore
    seq_desc[32*RDR_W_ADC_ADDR+:32] = $urandom;
    seq_desc[32*RDR_W_CAL0+:32] = $urandom;
  endtask

  task automatic start_pass();
    @(negedge clk);
    seq_cfar_start = 1'b1;
    @(negedge clk);
    seq_cfar_start = 1'b0;
  endtask

  // Run one pass to its end and the FIFO to empty
  task automatic run_pass();
    seen_count = 0;
    done_count = 0;
    map_reads  = 0;
    read_gaps  = 0;
    read_gap   = 0;
    done_gap   = 0;
    checking   = 1'b1;
    start_pass();
    cycles = 0;
    while ((done_count == 0 || cfar_busy || seen_count < exp_count) && cycles < CASE_WATCHDOG) begin
      @(negedge clk);
      cycles = cycles + 1;
    end
    repeat (8) @(negedge clk);
    checking = 1'b0;
    if (cycles >= CASE_WATCHDOG) begin
      $display("ERROR: case did not finish within %0d cycles (done %0d, busy %0b, seen %0d of %0d)",
               CASE_WATCHDOG, done_count, cfar_busy, seen_count, exp_count);
      errors = errors + 1;
    end
  endtask

  // Check counts, the done pulse and the stored range flags
  task automatic check_results();
    exp_reads = 0;
    if (dir[0]) exp_reads = map_cells;
    if (dir[1]) exp_reads = exp_reads + (((1 << log2d) + 2 * (guard + (2 << tcode))) << log2rb);
    else exp_reads = exp_reads + map_cells;
    if (done_count != 1) begin
      $display("ERROR: cfar_done pulsed %0d times", done_count);
      errors = errors + 1;
    end
    if (seen_count != exp_count) begin
      $display("ERROR: %0d detections seen, %0d expected", seen_count, exp_count);
      errors = errors + 1;
    end
    if (map_reads != exp_reads) begin
      $display("ERROR: %0d map reads, the pass needs %0d", map_reads, exp_reads);
      errors = errors + 1;
    end
    // Check the idle cycles
    span = guard + (2 << tcode);
    if (dir[0] && (read_gaps != 1 || read_gap != span + 9)) begin
      $display("ERROR: %0d gaps in the map reads, last of %0d cycles, expected one of %0d",
               read_gaps, read_gap, span + 9);
      errors = errors + 1;
    end
    if (!dir[0] && read_gaps != 0) begin
      $display("ERROR: %0d gaps in the map reads of a single sweep", read_gaps);
      errors = errors + 1;
    end
    if (done_gap != span + 17) begin
      $display("ERROR: cfar_done %0d cycles after the last read, expected %0d", done_gap,
               span + 17);
      errors = errors + 1;
    end
    if ({16'd0, cfar_found} != exp_found) begin
      $display("ERROR: cfar_found %0d, expected %0d", cfar_found, exp_found);
      errors = errors + 1;
    end
    if (cfar_det_valid || cfar_busy) begin
      $display("ERROR: unit not idle at the end (valid %0b, busy %0b)", cfar_det_valid, cfar_busy);
      errors = errors + 1;
    end
    for (index = 0; index < exp_flag_count; index = index + 1) begin
      flag_word = index >> 4;
      flag_bit  = index & 15;
      if (dut.u_flags.u_model.mem[flag_word][flag_bit] !== exp_flag[index]) begin
        if (errors < 40) begin
          $display("ERROR: range flag %0d (r=%0d d=%0d) expected %0d, seen %0b", index,
                   index & ((1 << log2rb) - 1), index >> log2rb, exp_flag[index],
                   dut.u_flags.u_model.mem[flag_word][flag_bit]);
        end
        errors = errors + 1;
      end
    end
  endtask

  // Start a pass, clear it in mid-flight and check that it leaves nothing behind
  task automatic clear_pass();
    checking   = 1'b0;
    done_count = 0;
    start_pass();
    repeat (clear_at) @(negedge clk);
    seq_clear = 1'b1;
    @(negedge clk);
    seq_clear = 1'b0;
    @(negedge clk);
    if (cfar_det_valid || cfar_busy || cfar_found != 0) begin
      $display("ERROR: clear left valid %0b busy %0b found %0d", cfar_det_valid, cfar_busy,
               cfar_found);
      errors = errors + 1;
    end
    repeat (20) @(negedge clk);
    if (cfar_det_valid || cfar_busy) begin
      $display("ERROR: unit woke after clear");
      errors = errors + 1;
    end
  endtask

  initial begin
    errors = 0;
    checking = 1'b0;
    ready_mode = READY_ALWAYS;
    stretch_count = 0;
    map_cells = RDR_MAP_MAX;
    map_reads = 0;
    tb_cycle = 0;
    last_read_cycle = 0;
    seen_count = 0;
    done_count = 0;
    exp_count = 0;
    rst_n = 1'b0;
    seq_cfar_start = 1'b0;
    seq_clear = 1'b0;
    seq_desc = {RDR_DESC_W{1'b0}};
    pass_count = 0;
    fail_count = 0;

    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    file = $fopen({vectors, "/cases.txt"}, "r");
    if (file == 0) begin
      $display("ERROR: cannot open %s/cases.txt", vectors);
      $display("TEST FAILED");
      $finish;
    end
    read_int(case_total);
    $display("tb_rdr_cfar: %0d cases", case_total);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (case_index = 0; case_index < case_total; case_index = case_index + 1) begin
      load_case();
      set_descriptor();
      case_errors = errors;
      if (clear_at != 0) clear_pass();
      run_pass();
      check_results();
      if (errors == case_errors) begin
        pass_count = pass_count + 1;
        $display(
            "case %0d %0s: pass (DIR %0d MODE %0d G %0d T %0d, %0dx%0d, %0d found, %0d cycles)",
            case_index, case_name, dir, mode, guard, 2 << tcode, 1 << log2rb, 1 << log2d,
            exp_found, cycles);
      end else begin
        fail_count = fail_count + 1;
        $display("case %0d %0s: FAIL with %0d errors", case_index, case_name, errors - case_errors);
      end
    end

    $fclose(file);
    $display("tb_rdr_cfar: %0d passed, %0d failed", pass_count, fail_count);
    if (errors == 0 && fail_count == 0 && pass_count == case_total) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
