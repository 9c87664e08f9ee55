// Frame queue properties

module wf_rdr_seq_queue_props (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_push,
    input wire [31:0] reg_push_addr,
    input wire        push_block,
    input wire        queue_pop,
    input wire        queue_discard,
    input wire        queue_push_refused,
    input wire [ 1:0] queue_level,
    input wire [31:0] queue_next_frame,
    input wire        head_valid,
    input wire [31:0] head_frame,
    input wire [31:0] head_addr,
    input wire [31:0] second_frame,
    input wire [31:0] second_addr
);

  // Reference queue of two entries, each a descriptor address and its frame number
  reg [1:0] model_level;
  reg [31:0] model_addr[0:1];
  reg [31:0] model_frame[0:1];
  reg [31:0] model_next;

  // A push is judged against the queue after a pop in the same cycle
  wire [1:0] level_after_pop = model_level - {1'b0, queue_pop};
  wire accept = reg_push && !push_block && !queue_discard && (level_after_pop != 2'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      model_level <= 2'd0;
      model_next  <= 32'd0;
    end else if (queue_discard) begin
      model_level <= 2'd0;
    end else begin
      if (queue_pop) begin
        model_addr[0]  <= model_addr[1];
        model_frame[0] <= model_frame[1];
      end
      if (accept) begin
        model_next <= model_next + 32'd1;
        model_addr[level_after_pop[0]] <= reg_push_addr;
        model_frame[level_after_pop[0]] <= model_next;
      end
      model_level <= level_after_pop + {1'b0, accept};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Refused exactly when blocked, discarding or full after the pop
      assert (queue_push_refused == (reg_push && !accept));

      // Entries leave in push order with their own address and frame number, none lost
      // and none repeated
      assert (queue_level == model_level);
      assert (head_valid == (model_level != 2'd0));
      assert (queue_next_frame == model_next);
      if (model_level != 2'd0) begin
        assert (head_addr == model_addr[0]);
        assert (head_frame == model_frame[0]);
      end
      if (model_level == 2'd2) begin
        assert (second_addr == model_addr[1]);
        assert (second_frame == model_frame[1]);
      end

      // The queue never holds more than two frames
      assert (queue_level <= 2'd2);

      // A pop only takes a frame that is there
      if (queue_pop) assert (head_valid);
    end
  end

endmodule
