// Radar pipelined FFT

module wf_rdr_fft (
    clk,
    rst_n,
    seq_clear,
    seq_fft_log2m,
    seq_fft_mask,
    win_fft_valid,
    win_fft_re,
    win_fft_im,
    win_fft_tag,
    fft_out_valid,
    fft_out_re,
    fft_out_im,
    fft_out_bin,
    fft_out_tag,
    fft_out_last,
    fft_sat_count,
    fft_busy
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAGE_SAT_W = 3;
  localparam integer MULT_SAT_W = 2;
  localparam integer MULTIPLIERS = 3;
  localparam integer SAT_SUM_W = 6;
  localparam integer OCCUPANCY_W = 9;
  localparam integer TAG_DEPTH = 4;
  localparam integer TAG_LEVEL_W = 3;
  localparam [RDR_LOG2_W-1:0] STAGES_CODE = RDR_FFT_STAGES[RDR_LOG2_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clear;
  input wire [RDR_LOG2_W-1:0] seq_fft_log2m;
  input wire [RDR_FFT_STAGES-1:0] seq_fft_mask;
  input wire win_fft_valid;
  input wire [RDR_PART_W-1:0] win_fft_re;
  input wire [RDR_PART_W-1:0] win_fft_im;
  input wire [RDR_TAG_W-1:0] win_fft_tag;
  output reg fft_out_valid;
  output reg [RDR_PART_W-1:0] fft_out_re;
  output reg [RDR_PART_W-1:0] fft_out_im;
  output reg [RDR_BIN_W-1:0] fft_out_bin;
  output reg [RDR_TAG_W-1:0] fft_out_tag;
  output reg fft_out_last;
  output reg [RDR_SAT_W-1:0] fft_sat_count;
  output wire fft_busy;

  function automatic [RDR_BIN_W-1:0] reverse_bits(input [RDR_BIN_W-1:0] value);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < RDR_BIN_W; bit_index = bit_index + 1) begin
        reverse_bits[bit_index] = value[RDR_BIN_W-1-bit_index];
      end
    end
  endfunction

  // Size and mask of the pass, aligned to the physical stages
  wire [RDR_LOG2_W-1:0] fft_entry = STAGES_CODE - seq_fft_log2m;
  wire [RDR_BIN_W-1:0] fft_size_mask = {RDR_BIN_W{1'b1}} >> fft_entry;
  wire [RDR_FFT_STAGES-1:0] fft_stage_scale = seq_fft_mask << fft_entry;

  reg fft_in_valid;
  reg [RDR_PART_W-1:0] fft_in_re;
  reg [RDR_PART_W-1:0] fft_in_im;
  reg [RDR_BIN_W-1:0] fft_entry_count;
  reg [RDR_BIN_W-1:0] fft_exit_count;
  reg [OCCUPANCY_W-1:0] fft_occupancy;

  wire fft_partial = (fft_entry_count != {RDR_BIN_W{1'b0}});
  wire fft_advance = win_fft_valid || (!fft_partial && fft_occupancy != {OCCUPANCY_W{1'b0}});
  wire fft_entry_last = (fft_entry_count == fft_size_mask);

  wire [RDR_FFT_STAGES-1:0] stage_out_valid;
  wire [RDR_FFT_STAGES*RDR_PART_W-1:0] stage_out_re;
  wire [RDR_FFT_STAGES*RDR_PART_W-1:0] stage_out_im;
  wire [RDR_FFT_STAGES*STAGE_SAT_W-1:0] stage_sat;
  wire [RDR_FFT_STAGES-2:0] link_valid;
  wire [(RDR_FFT_STAGES-1)*RDR_PART_W-1:0] link_re;
  wire [(RDR_FFT_STAGES-1)*RDR_PART_W-1:0] link_im;
  wire [MULTIPLIERS*MULT_SAT_W-1:0] mult_sat;

  wire fft_emit = fft_advance && stage_out_valid[RDR_FFT_STAGES-1];
  wire fft_exit_last = (fft_exit_count == fft_size_mask);

  // Take samples in, one pipeline step per sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_in_valid <= 1'b0;
    end else if (seq_clear) begin
      fft_in_valid <= 1'b0;
    end else if (fft_advance) begin
      fft_in_valid <= win_fft_valid;
    end
  end

  always @(posedge clk) begin
    if (win_fft_valid) begin
      fft_in_re <= win_fft_re;
      fft_in_im <= win_fft_im;
    end
  end

  // Count positions in and out of each transform, and the samples inside
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_entry_count <= {RDR_BIN_W{1'b0}};
      fft_exit_count  <= {RDR_BIN_W{1'b0}};
      fft_occupancy   <= {OCCUPANCY_W{1'b0}};
    end else if (seq_clear) begin
      fft_entry_count <= {RDR_BIN_W{1'b0}};
      fft_exit_count  <= {RDR_BIN_W{1'b0}};
      fft_occupancy   <= {OCCUPANCY_W{1'b0}};
    end else begin
      if (win_fft_valid) begin
        fft_entry_count <= fft_entry_last ? {RDR_BIN_W{1'b0}} : fft_entry_count + 1'b1;
      end
      if (fft_emit) begin
        fft_exit_count <= fft_exit_last ? {RDR_BIN_W{1'b0}} : fft_exit_count + 1'b1;
      end
      if (win_fft_valid && !fft_emit) fft_occupancy <= fft_occupancy + 1'b1;
      else if (fft_emit && !win_fft_valid) fft_occupancy <= fft_occupancy - 1'b1;
    end
  end

  // Butterfly stages, entered at stage 8 - m
  genvar stage;
  generate
    for (stage = 0; stage < RDR_FFT_STAGES; stage = stage + 1) begin : g_stage
      wire entry_here = (fft_entry == stage);
      wire in_valid;
      wire [RDR_PART_W-1:0] in_re;
      wire [RDR_PART_W-1:0] in_im;

      if (stage == 0) begin : g_first
        assign in_valid = entry_here && fft_in_valid;
        assign in_re = fft_in_re;
        assign in_im = fft_in_im;
      end else begin : g_chain
        assign in_valid = entry_here ? fft_in_valid : link_valid[stage-1];
        assign in_re = entry_here ? fft_in_re : link_re[(stage-1)*RDR_PART_W+:RDR_PART_W];
        assign in_im = entry_here ? fft_in_im : link_im[(stage-1)*RDR_PART_W+:RDR_PART_W];
      end

      wf_rdr_fft_stage #(
          .STAGE(stage)
      ) u_stage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (seq_clear),
          .advance  (fft_advance),
          .scale    (fft_stage_scale[stage]),
          .in_valid (in_valid),
          .in_re    (in_re),
          .in_im    (in_im),
          .out_valid(stage_out_valid[stage]),
          .out_re   (stage_out_re[stage*RDR_PART_W+:RDR_PART_W]),
          .out_im   (stage_out_im[stage*RDR_PART_W+:RDR_PART_W]),
          .sat_count(stage_sat[stage*STAGE_SAT_W+:STAGE_SAT_W])
      );

      // Close the pairs with a twiddle multiplier, except the last pair
      if (stage % 2 == 1 && stage < RDR_FFT_STAGES - 1) begin : g_multiplier
        wf_rdr_fft_multiplier #(
            .STAGE(stage)
        ) u_multiplier (
            .clk      (clk),
            .rst_n    (rst_n),
            .clear    (seq_clear),
            .advance  (fft_advance),
            .pair_mode(fft_entry < stage),
            .in_valid (stage_out_valid[stage]),
            .in_re    (stage_out_re[stage*RDR_PART_W+:RDR_PART_W]),
            .in_im    (stage_out_im[stage*RDR_PART_W+:RDR_PART_W]),
            .out_valid(link_valid[stage]),
            .out_re   (link_re[stage*RDR_PART_W+:RDR_PART_W]),
            .out_im   (link_im[stage*RDR_PART_W+:RDR_PART_W]),
            .sat_count(mult_sat[(stage/2)*MULT_SAT_W+:MULT_SAT_W])
        );
      end else if (stage < RDR_FFT_STAGES - 1) begin : g_link
        assign link_valid[stage] = stage_out_valid[stage];
        assign link_re[stage*RDR_PART_W+:RDR_PART_W] = stage_out_re[stage*RDR_PART_W+:RDR_PART_W];
        assign link_im[stage*RDR_PART_W+:RDR_PART_W] = stage_out_im[stage*RDR_PART_W+:RDR_PART_W];
      end
    end
  endgenerate

  // Hold the tag of every transform inside
  wire [RDR_TAG_W-1:0] tag_head;
  wire tag_valid;

  // The free-space flag and level are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_space;
  wire [TAG_LEVEL_W-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wf_fifo #(
      .WIDTH(RDR_TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear),
      .wr_valid(win_fft_valid && !fft_partial),
      .wr_ready(tag_space),
      .wr_data (win_fft_tag),
      .rd_valid(tag_valid),
      .rd_ready(fft_emit && fft_exit_last),
      .rd_data (tag_head),
      .level   (tag_level)
  );

  // Emit outputs in position order with their bins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_out_valid <= 1'b0;
    end else if (seq_clear) begin
      fft_out_valid <= 1'b0;
    end else begin
      fft_out_valid <= fft_emit;
    end
  end

  always @(posedge clk) begin
    if (fft_emit) begin
      fft_out_re   <= stage_out_re[(RDR_FFT_STAGES-1)*RDR_PART_W+:RDR_PART_W];
      fft_out_im   <= stage_out_im[(RDR_FFT_STAGES-1)*RDR_PART_W+:RDR_PART_W];
      fft_out_bin  <= reverse_bits(fft_exit_count) >> fft_entry;
      fft_out_tag  <= tag_head;
      fft_out_last <= fft_exit_last;
    end
  end

  // Add up the saturations of every stage and multiplier
  reg [SAT_SUM_W-1:0] sat_total;
  integer sat_index;

  always @(*) begin
    sat_total = {SAT_SUM_W{1'b0}};
    for (sat_index = 0; sat_index < RDR_FFT_STAGES; sat_index = sat_index + 1) begin
      sat_total = sat_total + {{(SAT_SUM_W - STAGE_SAT_W) {1'b0}},
                               stage_sat[sat_index*STAGE_SAT_W+:STAGE_SAT_W]};
    end
    for (sat_index = 0; sat_index < MULTIPLIERS; sat_index = sat_index + 1) begin
      sat_total = sat_total + {{(SAT_SUM_W - MULT_SAT_W) {1'b0}},
                               mult_sat[sat_index*MULT_SAT_W+:MULT_SAT_W]};
    end
  end

  // At most 26 saturations can happen in one cycle, so five bits hold the sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_sat_count <= {RDR_SAT_W{1'b0}};
    end else if (seq_clear) begin
      fft_sat_count <= {RDR_SAT_W{1'b0}};
    end else begin
      fft_sat_count <= sat_total[RDR_SAT_W-1:0];
    end
  end

  assign fft_busy = (fft_occupancy != {OCCUPANCY_W{1'b0}}) || fft_out_valid ||
      (sat_total != {SAT_SUM_W{1'b0}}) || (fft_sat_count != {RDR_SAT_W{1'b0}}) ||
      tag_valid;

endmodule
