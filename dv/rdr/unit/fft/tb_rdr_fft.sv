// FFT unit testbench

module tb_rdr_fft;

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WATCHDOG = 2_000_000;
  localparam integer DRAIN_LIMIT = 2_000;
  localparam integer CLEAR_NONE = 0;
  localparam integer CLEAR_PARTIAL = 1;
  localparam integer CLEAR_DRAINING = 2;

  reg clk;
  reg rst_n;
  reg seq_clear;
  reg [RDR_LOG2_W-1:0] seq_fft_log2m;
  reg [RDR_FFT_STAGES-1:0] seq_fft_mask;
  reg win_fft_valid;
  reg [RDR_PART_W-1:0] win_fft_re;
  reg [RDR_PART_W-1:0] win_fft_im;
  reg [RDR_TAG_W-1:0] win_fft_tag;
  wire fft_out_valid;
  wire [RDR_PART_W-1:0] fft_out_re;
  wire [RDR_PART_W-1:0] fft_out_im;
  wire [RDR_BIN_W-1:0] fft_out_bin;
  wire [RDR_TAG_W-1:0] fft_out_tag;
  wire fft_out_last;
  wire [RDR_SAT_W-1:0] fft_sat_count;
  wire fft_busy;

  wf_rdr_fft dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_clear    (seq_clear),
      .seq_fft_log2m(seq_fft_log2m),
      .seq_fft_mask (seq_fft_mask),
      .win_fft_valid(win_fft_valid),
      .win_fft_re   (win_fft_re),
      .win_fft_im   (win_fft_im),
      .win_fft_tag  (win_fft_tag),
      .fft_out_valid(fft_out_valid),
      .fft_out_re   (fft_out_re),
      .fft_out_im   (fft_out_im),
      .fft_out_bin  (fft_out_bin),
      .fft_out_tag  (fft_out_tag),
      .fft_out_last (fft_out_last),
      .fft_sat_count(fft_sat_count),
      .fft_busy     (fft_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Vectors written by gen.py
  typedef struct {
    int log2m;
    int mask;
    int count;
    int sat;
    int clear;
  } pass_t;

  typedef struct {
    int gap;
    int tag;
    int re;
    int im;
  } sample_t;

  typedef struct {
    int re;
    int im;
    int bin;
    int tag;
    int last;
  } output_t;

  pass_t passes[$];
  sample_t samples[$];
  output_t expected[$];

  int errors = 0;
  longint cycle = 0;
  int out_index = 0;
  int pass_sat = 0;
  int total_sat = 0;

  // Latency bookkeeping, in cycles in which the pipeline may advance
  longint open_cycles = 0;
  bit in_transform = 1'b0;
  longint first_in[$];
  int latency_min[9];
  int latency_max[9];
  bit out_first = 1'b1;
  bit discard = 1'b0;
  int discarded = 0;
  int current_log2m = 3;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic string describe(input output_t value);
    return $sformatf("%0d %0d bin %0d tag %0d last %0d", value.re, value.im, value.bin, value.tag,
                     value.last);
  endfunction

  task automatic read_vectors(input string folder);
    int file;
    pass_t entry;
    sample_t sample;
    output_t result;

    file = $fopen({folder, "/passes.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/passes.txt", folder);
    while ($fscanf(
        file, "%d %d %d %d %d", entry.log2m, entry.mask, entry.count, entry.sat, entry.clear
    ) == 5) begin
      passes.push_back(entry);
    end
    $fclose(file);

    file = $fopen({folder, "/input.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/input.txt", folder);
    while ($fscanf(
        file, "%d %d %d %d", sample.gap, sample.tag, sample.re, sample.im
    ) == 4) begin
      samples.push_back(sample);
    end
    $fclose(file);

    file = $fopen({folder, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/expect.txt", folder);
    while ($fscanf(
        file, "%d %d %d %d %d", result.re, result.im, result.bin, result.tag, result.last
    ) == 5) begin
      expected.push_back(result);
    end
    $fclose(file);
    $display("tb_rdr_fft: %0d passes, %0d samples, %0d outputs expected", passes.size(),
             samples.size(), expected.size());
  endtask

  // Check every output against the model, in order
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (!(in_transform && !win_fft_valid)) open_cycles <= open_cycles + 1;
      pass_sat <= pass_sat + int'(fft_sat_count);
      if (fft_out_valid && discard) begin
        discarded <= discarded + 1;
      end else if (fft_out_valid) begin
        output_t seen;
        output_t want;
        seen.re   = int'($signed(fft_out_re));
        seen.im   = int'($signed(fft_out_im));
        seen.bin  = int'(fft_out_bin);
        seen.tag  = int'(fft_out_tag);
        seen.last = int'(fft_out_last);
        if (out_index >= expected.size()) begin
          fail({"unexpected output ", describe(seen)});
        end else if (seen != expected[out_index]) begin
          want = expected[out_index];
          fail({
               $sformatf("output %0d: seen ", out_index),
               describe(seen),
               ", expected ",
               describe(want)
               });
        end
        if (out_first) begin
          int latency;
          if (first_in.size() == 0) begin
            fail("output before any transform entered");
          end else begin
            latency = int'(open_cycles - first_in.pop_front());
            if (latency < latency_min[current_log2m]) latency_min[current_log2m] = latency;
            if (latency > latency_max[current_log2m]) latency_max[current_log2m] = latency;
          end
        end
        out_first <= fft_out_last;
        out_index <= out_index + 1;
      end
    end
  end

  task automatic pulse_clear(input int pass_index);
    seq_clear = 1'b1;
    @(negedge clk);
    seq_clear = 1'b0;
    in_transform = 1'b0;
    out_first = 1'b1;
    first_in.delete();
    @(negedge clk);
    if (fft_busy) fail($sformatf("pass %0d: busy after seq_clear", pass_index));
  endtask

  // Drive one pass after the previous one has drained
  task automatic run_pass(input int pass_index, inout int sample_index);
    pass_t entry;
    int position;
    int size;
    int waited;
    entry  = passes[pass_index];
    size   = 1 << entry.log2m;

    waited = 0;
    while (fft_busy && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (fft_busy) fail($sformatf("pass %0d: FFT still busy before the size change", pass_index));
    repeat (2) @(negedge clk);
    seq_fft_log2m = RDR_LOG2_W'(entry.log2m);
    seq_fft_mask = RDR_FFT_STAGES'(entry.mask);
    current_log2m = entry.log2m;
    pass_sat = 0;
    discard = (entry.clear == CLEAR_DRAINING);

    for (int index = 0; index < entry.count; index++) begin
      sample_t sample;
      sample = samples[sample_index++];
      position = index % size;
      win_fft_valid = 1'b0;
      repeat (sample.gap) @(negedge clk);
      if (position == 0 && entry.clear == CLEAR_NONE) first_in.push_back(open_cycles);
      win_fft_valid = 1'b1;
      win_fft_re = RDR_PART_W'(sample.re);
      win_fft_im = RDR_PART_W'(sample.im);
      win_fft_tag = RDR_TAG_W'(sample.tag);
      in_transform = (position != size - 1);
      @(negedge clk);
    end
    win_fft_valid = 1'b0;

    if (entry.clear == CLEAR_PARTIAL) begin
      // Hold the partial transform, then clear it away
      repeat (20) @(negedge clk);
      if (fft_out_valid) fail("output while a partial transform holds the pipeline");
      pulse_clear(pass_index);
    end else if (entry.clear == CLEAR_DRAINING) begin
      // Clear while outputs are leaving, after which none may appear
      repeat (size / 2 + 5) @(negedge clk);
      pulse_clear(pass_index);
      discard = 1'b0;
    end

    waited = 0;
    while (fft_busy && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    if (fft_busy) fail($sformatf("pass %0d: FFT did not drain", pass_index));
    if (entry.clear != CLEAR_DRAINING && pass_sat != entry.sat) begin
      fail($sformatf("pass %0d: %0d saturations counted, model %0d", pass_index, pass_sat, entry.sat
           ));
    end
    if (entry.clear != CLEAR_DRAINING) total_sat += pass_sat;
    $display("pass %0d: m=%0d mask=%02x samples=%0d sat=%0d outputs so far=%0d errors=%0d",
             pass_index, entry.log2m, entry.mask, entry.count, pass_sat, out_index, errors);
  endtask

  initial begin
    string folder;
    int sample_index;
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";
    read_vectors(folder);
    for (int size_index = 0; size_index < 9; size_index++) begin
      latency_min[size_index] = 1 << 30;
      latency_max[size_index] = 0;
    end

    rst_n = 1'b0;
    seq_clear = 1'b0;
    seq_fft_log2m = RDR_LOG2_W'(RDR_LOG2_NMAX);
    seq_fft_mask = {RDR_FFT_STAGES{1'b1}};
    win_fft_valid = 1'b0;
    win_fft_re = '0;
    win_fft_im = '0;
    win_fft_tag = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    sample_index = 0;
    for (int pass_index = 0; pass_index < passes.size(); pass_index++) begin
      run_pass(pass_index, sample_index);
    end
    repeat (10) @(negedge clk);

    if (out_index != expected.size()) begin
      fail($sformatf("%0d outputs seen, %0d expected", out_index, expected.size()));
    end
    for (int log2m = RDR_LOG2_MIN; log2m <= RDR_LOG2_NMAX; log2m++) begin
      $display("latency m=%0d: %0d to %0d cycles (limit M + %0d = %0d)", log2m, latency_min[log2m],
               latency_max[log2m], RDR_FFT_EXTRA_LAT_MAX, (1 << log2m) + RDR_FFT_EXTRA_LAT_MAX);
      if (latency_max[log2m] > (1 << log2m) + RDR_FFT_EXTRA_LAT_MAX) begin
        fail($sformatf("latency of m=%0d above the limit", log2m));
      end
    end
    $display(
        "tb_rdr_fft: %0d outputs checked, %0d dropped by clears, %0d saturations counted, %0d errors",
        out_index, discarded, total_sat, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("ERROR: watchdog after %0d cycles", WATCHDOG);
    $display("TEST FAILED");
    $finish;
  end

endmodule
