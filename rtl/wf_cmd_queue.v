// Job queue

module wf_cmd_queue (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clr,
    input  wire        push_valid,
    input  wire [31:0] push_addr,
    input  wire [ 7:0] push_count,
    input  wire        push_block,
    output reg         push_err,
    output wire        job_valid,
    input  wire        job_ready,
    output wire [31:0] job_addr,
    output wire [ 7:0] job_count,
    output wire [ 7:0] job_num,
    output wire [ 2:0] qlevel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = 32;
  localparam integer COUNT_W = 8;
  localparam integer NUM_W = 8;
  localparam integer ENTRY_W = ADDR_W + COUNT_W + NUM_W;
  localparam integer PTR_W = $clog2(NPU_JOB_DEPTH);
  localparam [PTR_W:0] FULL_LEVEL = NPU_JOB_DEPTH[PTR_W:0];

  reg [ENTRY_W-1:0] queue_mem[0:NPU_JOB_DEPTH-1];
  reg [PTR_W:0] queue_wr_ptr;
  reg [PTR_W:0] queue_rd_ptr;
  reg [NUM_W-1:0] queue_next_num;

  wire [PTR_W:0] queue_level = queue_wr_ptr - queue_rd_ptr;
  wire queue_pop = job_valid && job_ready;

  // A job that starts in the same cycle makes room for the push, which wf_fifo cannot do
  wire queue_room = (queue_level != FULL_LEVEL) || queue_pop;

  // Refuse a push to a full queue, during a drain or with a zero count
  wire queue_accept = push_valid && queue_room && !push_block && (push_count != {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_err       <= 1'b0;
      queue_next_num <= {NUM_W{1'b0}};
      queue_wr_ptr   <= {(PTR_W + 1) {1'b0}};
      queue_rd_ptr   <= {(PTR_W + 1) {1'b0}};
    end else begin
      push_err <= push_valid && !queue_accept;
      if (queue_accept) queue_next_num <= queue_next_num + 1'b1;
      if (clr) begin
        queue_wr_ptr <= {(PTR_W + 1) {1'b0}};
        queue_rd_ptr <= {(PTR_W + 1) {1'b0}};
      end else begin
        if (queue_accept) queue_wr_ptr <= queue_wr_ptr + 1'b1;
        if (queue_pop) queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
    end
  end

  // Store entries; job_valid guards the unwritten ones
  always @(posedge clk) begin
    if (queue_accept) queue_mem[queue_wr_ptr[PTR_W-1:0]] <= {queue_next_num, push_count, push_addr};
  end

  wire [ENTRY_W-1:0] queue_head = queue_mem[queue_rd_ptr[PTR_W-1:0]];

  assign job_valid = (queue_wr_ptr != queue_rd_ptr);
  assign job_addr = queue_head[0+:ADDR_W];
  assign job_count = queue_head[ADDR_W+:COUNT_W];
  assign job_num = queue_head[ADDR_W+COUNT_W+:NUM_W];
  assign qlevel = queue_level;

endmodule
