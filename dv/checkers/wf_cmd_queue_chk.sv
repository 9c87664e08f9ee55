// Job queue checker

module wf_cmd_queue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clr,
    input logic        push_valid,
    input logic [31:0] push_addr,
    input logic [ 7:0] push_count,
    input logic        push_block,
    input logic        push_err,
    input logic        job_valid,
    input logic        job_ready,
    input logic [31:0] job_addr,
    input logic [ 7:0] job_count,
    input logic [ 7:0] job_num,
    input logic [ 2:0] qlevel
);

  localparam int DEPTH = 4;

  logic [47:0] chk_queue[$];
  logic [7:0] chk_accepted;

  // A push in the cycle a job starts is judged against the queue after the start
  wire chk_pop = chk_queue.size() != 0 && job_ready;
  wire chk_room = chk_queue.size() != DEPTH || chk_pop;
  wire chk_accept = push_valid && chk_room && !push_block && push_count != 8'd0;

  // Mirror the queue and the job numbers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_queue.delete();
      chk_accepted <= 8'd0;
    end else begin
      if (chk_accept) chk_accepted <= chk_accepted + 1'b1;
      if (clr) begin
        chk_queue.delete();
      end else begin
        if (chk_pop) void'(chk_queue.pop_front());
        if (chk_accept) chk_queue.push_back({chk_accepted, push_count, push_addr});
      end
    end
  end

  // Refusals
  a_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !chk_accept |=> push_err)
  else $error("job push not refused");

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_valid && !chk_accept) |=> !push_err)
  else $error("job push refused with room, a layer count and no block");

  // Occupancy and order
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n || clr) qlevel == chk_queue.size())
  else $error("queue level %0d, expected %0d", qlevel, chk_queue.size());

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clr) job_valid == (chk_queue.size() != 0))
  else $error("job_valid does not match the queue");

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      job_valid && chk_queue.size() != 0 |-> {job_num, job_count, job_addr} == chk_queue[0])
  else $error("job %0d left out of order or changed", job_num);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clr |=> !job_valid && qlevel == 3'd0)
  else $error("queue not emptied by clear");

  a_clear_block :
  assert property (@(posedge clk) disable iff (!rst_n) clr |-> push_block)
  else $error("queue cleared while pushes are open");

endmodule

bind wf_cmd_queue wf_cmd_queue_chk u_wf_cmd_queue_chk (.*);
