// Term serializer pairing properties

module wf_tenc_ser_props (
    input wire        clk,
    input wire        rst_n,
    input wire        step_load,
    input wire [15:0] col_pos,
    input wire [15:0] col_neg,
    input wire [15:0] row_pos,
    input wire [15:0] row_neg,
    input wire [ 3:0] act_max,
    input wire [ 3:0] wgt_max,
    input wire        col_valid,
    input wire        col_sign,
    input wire [ 3:0] col_exp,
    input wire        row_valid,
    input wire        row_sign,
    input wire [ 3:0] row_exp
);

  reg          props_tracking;
  reg  [ 15:0] props_col_digits;
  reg  [ 15:0] props_col_signs;
  reg  [ 15:0] props_row_digits;
  reg  [ 15:0] props_row_signs;
  reg  [  7:0] props_cycles;
  reg  [  7:0] props_window;
  reg  [255:0] props_seen;
  reg  [  7:0] props_pairs;

  wire         props_pair = col_valid && row_valid;
  wire [  7:0] props_pair_index = {col_exp, row_exp};
  wire [  7:0] props_pairs_now = props_pairs + props_pair;
  wire [  7:0] props_expected = $countones(props_col_digits) * $countones(props_row_digits);
  wire         props_after = props_cycles > props_window;

  // Record each step and the pairs it has presented
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      props_tracking <= 1'b0;
      props_cycles   <= 8'd0;
      props_pairs    <= 8'd0;
      props_seen     <= 256'd0;
    end else if (step_load) begin
      props_tracking   <= 1'b1;
      props_col_digits <= (act_max != 4'd0 && wgt_max != 4'd0) ? col_pos | col_neg : 16'd0;
      props_col_signs  <= col_neg;
      props_row_digits <= (act_max != 4'd0 && wgt_max != 4'd0) ? row_pos | row_neg : 16'd0;
      props_row_signs  <= row_neg;
      props_window     <= {4'd0, act_max} * {4'd0, wgt_max};
      props_cycles     <= 8'd1;
      props_pairs      <= 8'd0;
      props_seen       <= 256'd0;
    end else begin
      if (props_cycles != 8'hff) props_cycles <= props_cycles + 1'b1;
      if (props_pair) begin
        props_pairs <= props_pairs_now;
        props_seen[props_pair_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin

      // Check nothing is presented before the first step
      if (!props_tracking) assert (!col_valid && !row_valid);

      if (props_tracking) begin

        // Check every pair is a real one with its signs, and new
        if (props_pair) begin
          assert (props_col_digits[col_exp] && props_row_digits[row_exp]);
          assert (col_sign == props_col_signs[col_exp]);
          assert (row_sign == props_row_signs[row_exp]);
          assert (!props_seen[props_pair_index]);
        end

        // Check all pairs arrive within a x b cycles and valid stays low after
        if (props_after) assert (!col_valid && !row_valid);
        if (props_after || step_load) assert (props_pairs_now == props_expected);
      end
    end
  end

endmodule
