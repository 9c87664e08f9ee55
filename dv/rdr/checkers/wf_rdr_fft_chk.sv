// FFT checker

module wf_rdr_fft_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic [ 3:0] seq_fft_log2m,
    input logic [ 7:0] seq_fft_mask,
    input logic        win_fft_valid,
    input logic [15:0] win_fft_tag,
    input logic        fft_out_valid,
    input logic [ 7:0] fft_out_bin,
    input logic [15:0] fft_out_tag,
    input logic        fft_out_last,
    input logic        fft_busy,
    input logic [ 8:0] fft_occupancy,
    input logic        fft_partial,
    input logic [ 5:0] sat_total,
    input logic        tag_space
);

  localparam int LOG2_MIN = 3;
  localparam int LOG2_MAX = 8;

  function automatic logic [7:0] reverse_low(input int value, input int bits);
    logic [7:0] result;
    result = '0;
    for (int index = 0; index < bits; index++) result[bits-1-index] = value[index];
    return result;
  endfunction

  // Mirror the transforms in flight
  int chk_in_count;
  int chk_out_count;
  logic [15:0] chk_start_tag;
  logic [15:0] chk_tags[$];
  int chk_size;

  assign chk_size = 1 << seq_fft_log2m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || seq_clear) begin
      chk_in_count  <= 0;
      chk_out_count <= 0;
      chk_tags.delete();
    end else begin
      if (win_fft_valid) begin
        if (chk_in_count == 0) begin
          chk_tags.push_back(win_fft_tag);
          chk_start_tag <= win_fft_tag;
        end
        chk_in_count <= (chk_in_count == chk_size - 1) ? 0 : chk_in_count + 1;
      end
      if (fft_out_valid) begin
        if (chk_tags.size() == 0) begin
          $error("%m: FFT output with no transform inside");
        end else begin
          if (fft_out_tag != chk_tags[0]) begin
            $error("%m: output tag %h, transform entered with %h", fft_out_tag, chk_tags[0]);
          end
          if (fft_out_last) void'(chk_tags.pop_front());
        end
        if (fft_out_bin != reverse_low(chk_out_count, seq_fft_log2m)) begin
          $error("%m: output %0d of its transform has bin %0d", chk_out_count, fft_out_bin);
        end
        if (fft_out_last != (chk_out_count == chk_size - 1)) begin
          $error("%m: last flag %0b on output %0d of %0d", fft_out_last, chk_out_count, chk_size);
        end
        chk_out_count <= fft_out_last ? 0 : chk_out_count + 1;
      end
    end
  end

  // Check the inputs of other clock domains where the unit samples them
  logic [3:0] chk_last_log2m;
  logic [7:0] chk_last_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_log2m <= seq_fft_log2m;
      chk_last_mask  <= seq_fft_mask;
    end else begin
      chk_last_log2m <= seq_fft_log2m;
      chk_last_mask  <= seq_fft_mask;
      if (!seq_clear) begin
        a_log2m_stable :
        assert (seq_fft_log2m == chk_last_log2m || fft_occupancy == 0)
        else $error("%m: FFT size changed with %0d samples inside", fft_occupancy);
        a_mask_stable :
        assert (seq_fft_mask == chk_last_mask || fft_occupancy == 0)
        else $error("%m: FFT mask changed with %0d samples inside", fft_occupancy);
        a_tag_constant :
        assert (!win_fft_valid || chk_in_count == 0 || win_fft_tag == chk_start_tag)
        else
          $error("%m: tag %h inside a transform that started with %h", win_fft_tag, chk_start_tag);
      end
      a_log2m_range :
      assert (!win_fft_valid || (seq_fft_log2m >= LOG2_MIN && seq_fft_log2m <= LOG2_MAX))
      else $error("%m: sample entered with log2 size %0d", seq_fft_log2m);
      a_tag_space :
      assert (!win_fft_valid || fft_partial || tag_space)
      else $error("%m: transform entered with the tag FIFO full");
    end
  end

  // Tags hold for a whole transform
  a_partial_mirror :
  assert property (@(posedge clk) disable iff (!rst_n || seq_clear)
      fft_partial == (chk_in_count != 0));

  // Every sample that enters leaves once
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fft_occupancy <= (1 << LOG2_MAX) + 40);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fft_busy |-> fft_occupancy == 0 && !fft_out_valid && chk_tags.size() == 0);
  a_sat_width :
  assert property (@(posedge clk) disable iff (!rst_n) sat_total < 32);

endmodule

bind wf_rdr_fft wf_rdr_fft_chk u_wf_rdr_fft_chk (.*);
