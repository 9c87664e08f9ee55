// Post-processor delay line

module wf_post_pipe #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,
    input  wire             advance,
    input  wire [WIDTH-1:0] pipe_in,
    output wire [WIDTH-1:0] pipe_out
);

  reg  [WIDTH-1:0] pipe_stage[0:DEPTH-1];
  wire [WIDTH-1:0] pipe_feed [0:DEPTH-1];

  // Shift on every advance
  genvar stage;
  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      if (stage == 0) begin : g_head
        assign pipe_feed[stage] = pipe_in;
      end else begin : g_body
        assign pipe_feed[stage] = pipe_stage[stage-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pipe_stage[stage] <= {WIDTH{1'b0}};
        else if (clr) pipe_stage[stage] <= {WIDTH{1'b0}};
        else if (advance) pipe_stage[stage] <= pipe_feed[stage];
      end
    end
  endgenerate

  assign pipe_out = pipe_stage[DEPTH-1];

endmodule
