// Radar front end model
`timescale 1ns / 1ps

module wf_rdr_tb_frontend (
    input  logic   clk,
    input  longint cycle,
    output logic   chirp_tick
);

  // Chirp data of one frame, held back until each chirp falls due
  class frame_job;
    logic [31:0] addr[$];
    logic [63:0] data[$];
    int chirps;
    int chirp_words;
    int period;
  endclass

  int pending_ticks = 0;
  longint ticks_sent = 0;
  int jobs_running = 0;

  initial chirp_tick = 0;

  function automatic void note(input string text);
    $display("[%0d] frontend: %s", cycle, text);
  endfunction

  // Send one tick per cycle; two requests in one cycle go out on consecutive cycles
  always @(posedge clk) begin
    if (pending_ticks != 0) begin
      chirp_tick <= 1;
      pending_ticks--;
      ticks_sent++;
    end else begin
      chirp_tick <= 0;
    end
  end

  task automatic run_frame(input frame_job job);
    for (int k = 0; k < job.chirps; k++) begin
      repeat (job.period) @(posedge clk);
      for (int i = k * job.chirp_words; i < (k + 1) * job.chirp_words; i++)
        tb_rdr_top.u_mem.poke(job.addr[i], job.data[i]);
      pending_ticks++;
    end
    jobs_running--;
    note($sformatf("all %0d chirps written", job.chirps));
  endtask

  task automatic run_ticks(input int count, input int period);
    repeat (count) begin
      repeat (period) @(posedge clk);
      pending_ticks++;
    end
    jobs_running--;
    note($sformatf("%0d ticks sent", count));
  endtask

  // Save the frame's samples and poison them at once, then give chirps back in the background.
  // Poison is the inverted sample word, so a chirp read before its tick never matches.
  task automatic start_frame(input logic [31:0] adc_addr, input logic [31:0] chirp_pitch,
                             input logic [31:0] chan_pitch, input int channels,
                             input int chunk_bytes, input int chirps, input int period);
    frame_job job;
    logic [63:0] original[logic [28:0]];
    int words = (chunk_bytes + 7) / 8;
    job = new;
    job.chirps = chirps;
    job.period = period < 1 ? 1 : period;
    job.chirp_words = channels * words;
    for (int k = 0; k < chirps; k++) begin
      for (int c = 0; c < channels; c++) begin
        for (int i = 0; i < words; i++) begin
          logic [31:0] word_addr;
          word_addr = adc_addr + 32'(k) * chirp_pitch + 32'(c) * chan_pitch + 32'(i) * 8;
          if (!original.exists(word_addr[31:3]))
            original[word_addr[31:3]] = tb_rdr_top.u_mem.peek(word_addr);
          job.addr.push_back(word_addr);
          job.data.push_back(original[word_addr[31:3]]);
        end
      end
    end
    foreach (original[word]) tb_rdr_top.u_mem.poke({word, 3'b000}, ~original[word]);
    note($sformatf("%0d chirps of %0d channels poisoned, one every %0d cycles", chirps, channels,
                   job.period));
    jobs_running++;
    fork
      run_frame(job);
    join_none
  endtask

  task automatic start_ticks(input int count, input int period);
    jobs_running++;
    fork
      run_ticks(count, period < 1 ? 1 : period);
    join_none
  endtask

endmodule
