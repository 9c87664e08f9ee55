// AXI write, read and interrupt logger
`timescale 1ns / 1ps

module wf_tb_wr_mon (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic   [31:0] awaddr,
    input logic   [ 7:0] awlen,
    input logic          awvalid,
    input logic          awready,
    input logic   [63:0] wdata,
    input logic          wvalid,
    input logic          wready,
    input logic   [ 1:0] bresp,
    input logic          bvalid,
    input logic          bready,
    input logic   [31:0] araddr,
    input logic   [ 7:0] arlen,
    input logic          arvalid,
    input logic          arready,
    input logic          irq
);

  typedef struct {
    longint      cycle;
    logic [63:0] data;
  } beat_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
  } burst_t;

  int writes_fd = 0;
  int reads_fd = 0;
  int irq_fd = 0;
  longint write_beats = 0;
  longint read_bursts = 0;
  longint write_bursts = 0;

  burst_t aw_q[$];
  beat_t w_q[$];
  burst_t done_q[$];
  beat_t done_beats[$][$];
  logic irq_q = 0;

  function automatic void open(input string dir);
    writes_fd = $fopen({dir, "/writes.log"}, "w");
    reads_fd = $fopen({dir, "/reads.log"}, "w");
    irq_fd = $fopen({dir, "/irq.log"}, "w");
  endfunction

  function automatic void log_burst(input string resp);
    burst_t head;
    beat_t  beats[$];
    head  = done_q.pop_front();
    beats = done_beats.pop_front();
    foreach (beats[i]) begin
      if (writes_fd != 0)
        $fdisplay(
            writes_fd,
            "%0d %08h %016h %s",
            beats[i].cycle,
            head.addr + 32'(i) * 8,
            beats[i].data,
            resp
        );
      write_beats++;
    end
    write_bursts++;
  endfunction

  // Log bursts whose response never came, then forget partial ones
  function automatic void flush();
    while (done_q.size() != 0) log_burst("-");
    aw_q.delete();
    w_q.delete();
  endfunction

  function automatic void close();
    flush();
    if (writes_fd != 0) $fclose(writes_fd);
    if (reads_fd != 0) $fclose(reads_fd);
    if (irq_fd != 0) $fclose(irq_fd);
    writes_fd = 0;
    reads_fd = 0;
    irq_fd = 0;
  endfunction

  always @(negedge rst_n) flush();

  always @(posedge clk) begin
    if (rst_n) begin
      // Log read requests
      if (arvalid && arready) begin
        if (reads_fd != 0) $fdisplay(reads_fd, "%0d %08h %0h", cycle, araddr, arlen);
        read_bursts++;
      end

      // Pair write beats with their addresses
      if (awvalid && awready) aw_q.push_back('{awaddr, awlen});
      if (wvalid && wready) w_q.push_back('{cycle, wdata});
      if (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].len)) begin
        beat_t beats[$];
        beats.delete();
        for (int i = 0; i <= int'(aw_q[0].len); i++) beats.push_back(w_q.pop_front());
        done_q.push_back(aw_q.pop_front());
        done_beats.push_back(beats);
      end

      // Log a burst with the response it was given
      if (bvalid && bready) begin
        if (done_q.size() != 0) log_burst($sformatf("%0d", bresp));
      end
    end

    // Log interrupt level changes outside reset
    if (rst_n && irq !== irq_q && irq_fd != 0) $fdisplay(irq_fd, "%0d %0d", cycle, irq);
    irq_q <= rst_n ? irq : 1'b0;
  end

endmodule
