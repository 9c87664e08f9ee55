// FIFO ordering properties

module wf_fifo_props #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clr,
    input wire             wr_valid,
    input wire             wr_ready,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_valid,
    input wire             rd_ready,
    input wire [WIDTH-1:0] rd_data,
    input wire [$clog2(DEPTH):0] level,
    input wire             track_en
);

  localparam integer CNT_W = 8;

  reg [CNT_W-1:0] props_pushed;
  reg [CNT_W-1:0] props_popped;
  reg             props_tracking;
  reg [CNT_W-1:0] props_track_seq;
  reg [WIDTH-1:0] props_track_data;

  wire props_push = wr_valid && wr_ready;
  wire props_pop  = rd_valid && rd_ready;
  wire [CNT_W-1:0] props_held = props_pushed - props_popped;

  // Count transfers and pick one pushed word to follow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      props_pushed   <= {CNT_W{1'b0}};
      props_popped   <= {CNT_W{1'b0}};
      props_tracking <= 1'b0;
    end else if (clr) begin
      props_pushed   <= {CNT_W{1'b0}};
      props_popped   <= {CNT_W{1'b0}};
      props_tracking <= 1'b0;
    end else begin
      if (props_push) props_pushed <= props_pushed + 1'b1;
      if (props_pop) props_popped <= props_popped + 1'b1;
      if (props_push && track_en && !props_tracking) begin
        props_tracking   <= 1'b1;
        props_track_seq  <= props_pushed;
        props_track_data <= wr_data;
      end
      if (props_pop && props_tracking && props_popped == props_track_seq) props_tracking <= 1'b0;
    end
  end

  // Check occupancy, ordering and integrity
  always @(posedge clk) begin
    if (rst_n && !clr) begin
      assert (props_held <= DEPTH);
      assert (level == props_held);
      assert (!props_tracking || (props_track_seq - props_popped) < props_held);
      assert (rd_valid == (props_held != 0));
      assert (wr_ready == (props_held != DEPTH));
      if (props_tracking && rd_valid && props_popped == props_track_seq)
        assert (rd_data == props_track_data);
    end
  end

endmodule
