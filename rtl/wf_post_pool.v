// Post-processor clamp, ReLU and max-pool

module wf_post_pool (
    clk,
    rst_n,
    pool_clear,
    pool_advance,
    pool_value,
    pool_out16,
    pool_relu,
    pool_nf,
    pool_take,
    pool_enable,
    pool_first,
    pool_result
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHANNELS = NPU_ROWS;
  localparam integer VALUE_W = 16;
  localparam [VALUE_W-1:0] INT8_MAX = 16'sd127;
  localparam [VALUE_W-1:0] INT8_MIN = -16'sd128;

  input wire clk;
  input wire rst_n;
  input wire pool_clear;
  input wire pool_advance;
  input wire [CHANNELS*VALUE_W-1:0] pool_value;
  input wire pool_out16;
  input wire pool_relu;
  input wire [PASS_NF_W-1:0] pool_nf;
  input wire pool_take;
  input wire pool_enable;
  input wire pool_first;
  output wire [CHANNELS*VALUE_W-1:0] pool_result;

  reg [VALUE_W-1:0] pool_clamp_s12[0:CHANNELS-1];
  reg pool_take_s12;
  reg pool_enable_s12;
  reg pool_first_s12;
  reg [VALUE_W-1:0] pool_max_s13[0:CHANNELS-1];

  // Carry the pooling controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_take_s12   <= 1'b0;
      pool_enable_s12 <= 1'b0;
      pool_first_s12  <= 1'b0;
    end else if (pool_clear) begin
      pool_take_s12   <= 1'b0;
      pool_enable_s12 <= 1'b0;
      pool_first_s12  <= 1'b0;
    end else if (pool_advance) begin
      pool_take_s12   <= pool_take;
      pool_enable_s12 <= pool_enable;
      pool_first_s12  <= pool_first;
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin : g_channel
      wire [VALUE_W-1:0] value = pool_value[ch*VALUE_W+:VALUE_W];
      wire signed [VALUE_W-1:0] value_signed = value;
      wire high = ~pool_out16 & (value_signed > $signed(INT8_MAX));
      wire low = ~pool_out16 & (value_signed < $signed(INT8_MIN));
      wire negative = value[VALUE_W-1];
      wire present = (ch < pool_nf);

      // Clamp, ReLU and mask
      always @(posedge clk) begin
        if (pool_advance) begin
          if (!present || (pool_relu && negative)) pool_clamp_s12[ch] <= {VALUE_W{1'b0}};
          else if (high) pool_clamp_s12[ch] <= INT8_MAX;
          else if (low) pool_clamp_s12[ch] <= INT8_MIN;
          else pool_clamp_s12[ch] <= value;
        end
      end

      // Track the window maximum
      wire signed [VALUE_W-1:0] clamp_signed = pool_clamp_s12[ch];
      wire signed [VALUE_W-1:0] max_signed = pool_max_s13[ch];
      wire keep_max = pool_enable_s12 & ~pool_first_s12 & (max_signed > clamp_signed);

      always @(posedge clk) begin
        if (pool_advance && pool_take_s12 && !keep_max) pool_max_s13[ch] <= pool_clamp_s12[ch];
      end

      assign pool_result[ch*VALUE_W+:VALUE_W] = pool_max_s13[ch];
    end
  endgenerate

endmodule
