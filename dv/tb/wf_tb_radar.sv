// Radar DSP frame writer
`timescale 1ns / 1ps

module wf_tb_radar (
    input  logic          clk,
    input  longint        cycle,
    output logic          dsp_valid,
    output logic   [31:0] dsp_addr,
    output logic   [63:0] dsp_data
);

  logic [31:0] base;
  int words;
  int period;
  int frames;
  int frame;
  int word;
  longint next_start;
  bit active = 0;
  bit writing = 0;
  int log_fd = 0;

  initial begin
    dsp_valid = 0;
    dsp_addr  = 0;
    dsp_data  = 0;
  end

  // Word i of frame k holds the frame number, the word index and the inverted index
  function automatic logic [63:0] frame_word(input int frame_index, input int word_index);
    return {16'(frame_index), 16'(word_index), ~32'(word_index)};
  endfunction

  function automatic void start(input logic [31:0] addr, input int frame_words,
                                input int frame_period, input int frame_count);
    base = addr;
    words = frame_words;
    period = frame_period;
    frames = frame_count;
    frame = 0;
    word = 0;
    next_start = cycle + 1;
    writing = 0;
    active = (frame_words > 0 && frame_count > 0);
  endfunction

  function automatic bit busy();
    return active;
  endfunction

  // Write one word per cycle; a frame that falls due mid-frame starts after it
  always @(posedge clk) begin
    dsp_valid <= 0;
    if (active) begin
      if (!writing && cycle >= next_start) begin
        writing = 1;
        word = 0;
        next_start += period;
        if (log_fd != 0) $fdisplay(log_fd, "[%0d] radar frame %0d at %08h", cycle, frame, base);
      end
      if (writing) begin
        dsp_valid <= 1;
        dsp_addr  <= base + 32'(word) * 8;
        dsp_data  <= frame_word(frame, word);
        word++;
        if (word == words) begin
          writing = 0;
          frame++;
          if (frame == frames) active = 0;
        end
      end
    end
  end

endmodule
