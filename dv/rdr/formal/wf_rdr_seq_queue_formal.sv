// Frame queue proof harness

module wf_rdr_seq_queue_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_clear,
    input wire        reg_enable,
    input wire        reg_push,
    input wire [31:0] reg_push_addr,
    input wire        push_block,
    input wire        start_try,
    input wire        queue_discard,
    input wire        fetch_hold,
    input wire        fetch_rd_ready,
    input wire        dma_rd_data_valid,
    input wire [63:0] dma_rd_data,
    input wire [ 1:0] dma_rd_data_dest,
    input wire        dma_rd_err,
    input wire [ 1:0] dma_rd_err_dest
);

  wire queue_push_refused;
  wire [1:0] queue_level;
  wire [31:0] queue_next_frame;
  wire head_valid;
  wire [31:0] head_frame;
  wire head_checked;
  wire head_failed;
  wire fetch_active;
  wire fetch_rd_valid;
  wire [31:0] fetch_rd_addr;

  // Start in reset
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  always @(*) if (formal_init) assume (!rst_n);

  // Pop and discard as the sequencer does: a frame starts only from a checked head, a clear
  // always discards, and a start and a discard never meet
  wire queue_pop = start_try && head_valid && head_checked && reg_enable;

  always @(*) begin
    if (seq_clear) assume (queue_discard);
    if (queue_discard) assume (!start_try);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  wf_rdr_seq_queue u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_clear         (seq_clear),
      .reg_enable        (reg_enable),
      .reg_push          (reg_push),
      .reg_push_addr     (reg_push_addr),
      .push_block        (push_block),
      .queue_pop         (queue_pop),
      .queue_discard     (queue_discard),
      .fetch_hold        (fetch_hold),
      .queue_push_refused(queue_push_refused),
      .queue_level       (queue_level),
      .queue_next_frame  (queue_next_frame),
      .head_valid        (head_valid),
      .head_frame        (head_frame),
      .head_checked      (head_checked),
      .head_failed       (head_failed),
      .head_code         (),
      .head_field        (),
      .head_desc         (),
      .fetch_active      (fetch_active),
      .fetch_rd_valid    (fetch_rd_valid),
      .fetch_rd_ready    (fetch_rd_ready),
      .fetch_rd_addr     (fetch_rd_addr),
      .dma_rd_data_valid (dma_rd_data_valid),
      .dma_rd_data       (dma_rd_data),
      .dma_rd_data_dest  (dma_rd_data_dest),
      .dma_rd_err        (dma_rd_err),
      .dma_rd_err_dest   (dma_rd_err_dest)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wf_rdr_seq_queue_props u_props (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_push          (reg_push),
      .reg_push_addr     (reg_push_addr),
      .push_block        (push_block),
      .queue_pop         (queue_pop),
      .queue_discard     (queue_discard),
      .queue_push_refused(queue_push_refused),
      .queue_level       (queue_level),
      .queue_next_frame  (queue_next_frame),
      .head_valid        (head_valid),
      .head_frame        (head_frame),
      .head_addr         (fetch_rd_addr),
      .second_frame      (u_queue.entry_frame[1]),
      .second_addr       (u_queue.entry_addr[1])
  );

endmodule
