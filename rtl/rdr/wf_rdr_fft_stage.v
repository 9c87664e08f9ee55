// FFT butterfly stage

module wf_rdr_fft_stage (
    clk,
    rst_n,
    clear,
    advance,
    scale,
    in_valid,
    in_re,
    in_im,
    out_valid,
    out_re,
    out_im,
    sat_count
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer STAGE = 0;

  localparam integer SPAN_LOG2 = RDR_FFT_STAGES - 1 - STAGE;
  localparam integer SPAN = 1 << SPAN_LOG2;
  localparam integer COUNT_W = SPAN_LOG2 + 1;
  localparam integer WIDE_W = RDR_PART_W + 2;
  localparam integer STAGE_SAT_W = 3;
  localparam signed [WIDE_W-1:0] PART_MAX = 32767;
  localparam signed [WIDE_W-1:0] PART_MIN = -32768;
  localparam signed [WIDE_W-1:0] ROT_MIN = -32767;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire advance;
  input wire scale;
  input wire in_valid;
  input wire [RDR_PART_W-1:0] in_re;
  input wire [RDR_PART_W-1:0] in_im;
  output reg out_valid;
  output reg [RDR_PART_W-1:0] out_re;
  output reg [RDR_PART_W-1:0] out_im;
  output reg [STAGE_SAT_W-1:0] sat_count;

  // Halve one part with rounding, or saturate it
  // Halving a - b + 1 can give 32768, so the halved value is saturated as well.
  function automatic [RDR_PART_W:0] scale_part(input signed [WIDE_W-1:0] value, input scale_on);
    reg signed [WIDE_W-1:0] scaled;
    begin
      scaled = scale_on ? (value >>> 1) : value;
      if (scaled > PART_MAX) scale_part = {1'b1, PART_MAX[RDR_PART_W-1:0]};
      else if (scaled < PART_MIN) scale_part = {1'b1, PART_MIN[RDR_PART_W-1:0]};
      else scale_part = {1'b0, scaled[RDR_PART_W-1:0]};
    end
  endfunction

  // Scale a part that -j negates, given as b - a
  // The rotation saturates once more, so this part can count two saturations.
  function automatic [RDR_PART_W+1:0] scale_negated(input signed [WIDE_W-1:0] value,
                                                    input scale_on);
    reg signed [WIDE_W-1:0] scaled;
    reg [1:0] sats;
    begin
      scaled = scale_on ? (value >>> 1) : value;
      sats   = 2'd0;
      if (scale_on) begin
        if (scaled < ROT_MIN) sats = 2'd1;
      end else begin
        if (value < ROT_MIN) sats = sats + 2'd1;
        if (value > PART_MAX) sats = sats + 2'd1;
        if (value > PART_MAX + 1) sats = sats + 2'd1;
      end
      if (scaled > PART_MAX) scale_negated = {sats, PART_MAX[RDR_PART_W-1:0]};
      else if (scaled < ROT_MIN) scale_negated = {sats, ROT_MIN[RDR_PART_W-1:0]};
      else scale_negated = {sats, scaled[RDR_PART_W-1:0]};
    end
  endfunction

  reg [COUNT_W-1:0] stage_count;
  wire stage_rotate;
  wire stage_butterfly = in_valid && stage_count[SPAN_LOG2];

  wire delay_valid;
  wire [RDR_PART_W-1:0] delay_re;
  wire [RDR_PART_W-1:0] delay_im;

  wire signed [WIDE_W-1:0] a_re = {{2{delay_re[RDR_PART_W-1]}}, delay_re};
  wire signed [WIDE_W-1:0] a_im = {{2{delay_im[RDR_PART_W-1]}}, delay_im};
  wire signed [WIDE_W-1:0] b_re = {{2{in_re[RDR_PART_W-1]}}, in_re};
  wire signed [WIDE_W-1:0] b_im = {{2{in_im[RDR_PART_W-1]}}, in_im};
  wire signed [WIDE_W-1:0] round_bit = {{(WIDE_W - 1) {1'b0}}, scale};

  wire signed [WIDE_W-1:0] sum_re = a_re + b_re + round_bit;
  wire signed [WIDE_W-1:0] sum_im = a_im + b_im + round_bit;
  wire signed [WIDE_W-1:0] diff_im = a_im - b_im + round_bit;
  wire signed [WIDE_W-1:0] diff_re = stage_rotate ? b_re - a_re : a_re - b_re + round_bit;

  wire [RDR_PART_W:0] u_re = scale_part(sum_re, scale);
  wire [RDR_PART_W:0] u_im = scale_part(sum_im, scale);
  wire [RDR_PART_W:0] v_im = scale_part(diff_im, scale);
  wire [RDR_PART_W:0] v_re = scale_part(diff_re, scale);
  wire [RDR_PART_W+1:0] v_neg = scale_negated(diff_re, scale);

  wire [RDR_PART_W-1:0] store_re;
  wire [RDR_PART_W-1:0] store_im;
  wire [STAGE_SAT_W-1:0] v_sats;
  wire [STAGE_SAT_W-1:0] butterfly_sats;

  // Rotate by -j in the second half of each span of the first stage of a pair
  generate
    if (STAGE % 2 == 0) begin : g_rotate
      assign stage_rotate = stage_count[SPAN_LOG2-1];
    end else begin : g_no_rotate
      assign stage_rotate = 1'b0;
    end
  endgenerate

  assign store_re = stage_rotate ? v_im[RDR_PART_W-1:0] : v_re[RDR_PART_W-1:0];
  assign store_im = stage_rotate ? v_neg[RDR_PART_W-1:0] : v_im[RDR_PART_W-1:0];
  assign v_sats = stage_rotate ? {1'b0, v_neg[RDR_PART_W+1:RDR_PART_W]} : {2'b00, v_re[RDR_PART_W]};
  assign butterfly_sats = {2'b00, u_re[RDR_PART_W]} + {2'b00, u_im[RDR_PART_W]} +
      {2'b00, v_im[RDR_PART_W]} + v_sats;

  // Count the positions of arriving samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count <= {COUNT_W{1'b0}};
    end else if (clear) begin
      stage_count <= {COUNT_W{1'b0}};
    end else if (advance && in_valid) begin
      stage_count <= stage_count + 1'b1;
    end
  end

  // Store the first half of each block and the differences of the second
  wf_rdr_fft_delay #(
      .LENGTH(SPAN),
      .WIDTH (2 * RDR_PART_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .advance (advance),
      .wr_valid(in_valid),
      .wr_data (stage_butterfly ? {store_re, store_im} : {in_re, in_im}),
      .rd_valid(delay_valid),
      .rd_data ({delay_re, delay_im})
  );

  // Pass sums on, or the stored samples in the first half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= stage_butterfly || delay_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      out_re <= stage_butterfly ? u_re[RDR_PART_W-1:0] : delay_re;
      out_im <= stage_butterfly ? u_im[RDR_PART_W-1:0] : delay_im;
    end
  end

  // Report saturations once per advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count <= {STAGE_SAT_W{1'b0}};
    end else if (clear) begin
      sat_count <= {STAGE_SAT_W{1'b0}};
    end else begin
      sat_count <= (advance && stage_butterfly) ? butterfly_sats : {STAGE_SAT_W{1'b0}};
    end
  end

endmodule
