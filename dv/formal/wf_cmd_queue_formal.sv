// Job queue proof harness

module wf_cmd_queue_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        clr,
    input wire        push_valid,
    input wire [31:0] push_addr,
    input wire [ 7:0] push_count,
    input wire        push_block,
    input wire        job_ready,
    input wire        track_en
);

  wire        push_err;
  wire        job_valid;
  wire [31:0] job_addr;
  wire [ 7:0] job_count;
  wire [ 7:0] job_num;
  wire [ 2:0] qlevel;

  // Start in reset
  reg         formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  always @(*) if (formal_init) assume (!rst_n);

  // Hold pushes off while the queue clears, as the command processor does during a drain
  always @(*) if (clr) assume (push_block);

  wf_cmd_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr),
      .push_valid(push_valid),
      .push_addr (push_addr),
      .push_count(push_count),
      .push_block(push_block),
      .push_err  (push_err),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .job_addr  (job_addr),
      .job_count (job_count),
      .job_num   (job_num),
      .qlevel    (qlevel)
  );

  wf_cmd_queue_props u_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr),
      .push_valid(push_valid),
      .push_addr (push_addr),
      .push_count(push_count),
      .push_block(push_block),
      .push_err  (push_err),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .job_addr  (job_addr),
      .job_count (job_count),
      .job_num   (job_num),
      .qlevel    (qlevel),
      .track_en  (track_en)
  );

  // Tie the stored entries to the reference for induction
  wire [ 2:0] formal_track_ptr = u_queue.queue_rd_ptr + u_props.props_track_pos;
  wire [47:0] formal_track_entry = u_queue.queue_mem[formal_track_ptr[1:0]];

  always @(posedge clk) begin
    if (rst_n) assert (u_queue.queue_next_num == u_props.props_accepted);
    if (rst_n && !clr) begin
      if (u_props.props_tracking)
        assert (formal_track_entry == {u_props.props_track_num, u_props.props_track_count, u_props.props_track_addr});
      for (int i = 0; i < 4; i++) begin
        automatic logic [ 2:0] ptr = u_queue.queue_rd_ptr + i[2:0];
        automatic logic [47:0] entry = u_queue.queue_mem[ptr[1:0]];
        if (i < u_props.props_level) assert (entry[47:40] == u_props.props_head_num + i[7:0]);
      end
    end
  end

endmodule
