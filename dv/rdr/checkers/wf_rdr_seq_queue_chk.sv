// Radar frame queue checker

module wf_rdr_seq_queue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_push,
    input logic [31:0] reg_push_addr,
    input logic        push_block,
    input logic        queue_pop,
    input logic        queue_discard,
    input logic        queue_push_refused,
    input logic [ 1:0] queue_level,
    input logic [31:0] queue_next_frame,
    input logic        head_valid,
    input logic [31:0] head_frame,
    input logic [31:0] fetch_rd_addr
);

  // Reference queue of descriptor addresses and frame numbers
  logic [31:0] model_addr[$];
  logic [31:0] model_frame[$];
  logic [31:0] model_next;
  logic [1:0] model_level;
  logic [31:0] model_head_addr;
  logic [31:0] model_head_frame;

  // A push is judged against the queue after a pop in the same cycle
  wire [1:0] level_after_pop = model_level - {1'b0, queue_pop};
  wire accept = reg_push && !push_block && !queue_discard && (level_after_pop != 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_addr.delete();
      model_frame.delete();
      model_next = '0;
    end else if (queue_discard) begin
      model_addr.delete();
      model_frame.delete();
    end else begin
      if (queue_pop && model_addr.size() != 0) begin
        void'(model_addr.pop_front());
        void'(model_frame.pop_front());
      end
      if (accept) begin
        model_addr.push_back(reg_push_addr);
        model_frame.push_back(model_next);
        model_next++;
      end
    end

    // Copy the head
    model_level = 2'(model_addr.size());
    model_head_addr = (model_addr.size() != 0) ? model_addr[0] : '0;
    model_head_frame = (model_frame.size() != 0) ? model_frame[0] : '0;
  end

  // Refused exactly when blocked, discarding or full after the pop
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push_refused == (reg_push && !accept))
  else $error("wf_rdr_seq_queue_chk: push refused %0d at level %0d", queue_push_refused,
              model_level);

  // Frames leave in push order with their own address and number, none lost or repeated
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_level == model_level && head_valid == (model_level != 2'd0) &&
      queue_next_frame == model_next)
  else $error("wf_rdr_seq_queue_chk: level %0d next %0d, expected %0d next %0d", queue_level,
              queue_next_frame, model_level, model_next);

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> fetch_rd_addr == model_head_addr && head_frame == model_head_frame)
  else $error("wf_rdr_seq_queue_chk: head %08h frame %0d, expected %08h frame %0d",
              fetch_rd_addr, head_frame, model_head_addr, model_head_frame);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> head_valid)
  else $error("wf_rdr_seq_queue_chk: pop of an empty queue");

endmodule

bind wf_rdr_seq_queue wf_rdr_seq_queue_chk u_wf_rdr_seq_queue_chk (.*);
