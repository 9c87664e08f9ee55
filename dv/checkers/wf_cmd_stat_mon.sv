// DMA wait split per layer

module wf_cmd_stat_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        clr,
    input logic [31:0] now,
    input logic        start_valid,
    input logic        start_entry,
    input logic [ 1:0] ent_valid,
    input logic [ 1:0] ent_ended,
    input logic [31:0] dma_wait0,
    input logic [31:0] dma_wait1,
    input logic [31:0] steps0,
    input logic [31:0] steps1,
    input logic [31:0] desc0,
    input logic [31:0] desc1,
    input logic        build_pending,
    input logic        build_entry
);

  int fd = 0;
  longint wait_before[2] = '{0, 0};
  longint wait_after[2] = '{0, 0};
  logic [31:0] seen[2] = '{0, 0};

  // Write stall.log beside the other logs of a top-level run
  initial begin
    string dir;
    if ($value$plusargs("out=%s", dir)) fd = $fopen({dir, "/stall.log"}, "w");
  end

  final if (fd != 0) $fclose(fd);

  // Book each DMA_WAIT increment to the time before or after the layer's first step.
  // A cycle that counts a wait starts no step, so the step count seen with the
  // increment is the one of the counted cycle.
  always @(posedge clk) begin
    logic [31:0] wait_now[2];
    logic [31:0] steps_now[2];
    wait_now  = '{dma_wait0, dma_wait1};
    steps_now = '{steps0, steps1};
    for (int index = 0; index < 2; index++) begin
      if (!rst_n || clr || (start_valid && start_entry == index[0])) begin
        wait_before[index] = 0;
        wait_after[index]  = 0;
        seen[index]   = 0;
      end else if (ent_valid[index] && wait_now[index] != seen[index]) begin
        if (steps_now[index] == 0) wait_before[index] += longint'(wait_now[index] - seen[index]);
        else wait_after[index] += longint'(wait_now[index] - seen[index]);
        seen[index] = wait_now[index];
      end
    end

    // Log the split with the record as it is queued
    if (rst_n && build_pending && fd != 0)
      $fdisplay(fd, "%0d %08h %0d %0d %0d", now, build_entry ? desc1 : desc0,
                build_entry ? dma_wait1 : dma_wait0, wait_before[build_entry], wait_after[build_entry]);
  end

endmodule

bind wf_cmd_stat wf_cmd_stat_mon u_stat_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .clr          (clr),
    .now          (now),
    .start_valid  (start_valid),
    .start_entry  (start_entry),
    .ent_valid    (ent_valid),
    .ent_ended    (ent_ended),
    .dma_wait0    (ent_dma_wait[0]),
    .dma_wait1    (ent_dma_wait[1]),
    .steps0       (ent_steps[0]),
    .steps1       (ent_steps[1]),
    .desc0        (ent_desc_addr[0]),
    .desc1        (ent_desc_addr[1]),
    .build_pending(build_pending),
    .build_entry  (build_entry)
);
