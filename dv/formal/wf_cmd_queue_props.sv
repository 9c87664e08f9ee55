// Job queue properties

module wf_cmd_queue_props (
    input wire        clk,
    input wire        rst_n,
    input wire        clr,
    input wire        push_valid,
    input wire [31:0] push_addr,
    input wire [ 7:0] push_count,
    input wire        push_block,
    input wire        push_err,
    input wire        job_valid,
    input wire        job_ready,
    input wire [31:0] job_addr,
    input wire [ 7:0] job_count,
    input wire [ 7:0] job_num,
    input wire [ 2:0] qlevel,
    input wire        track_en
);

  localparam [2:0] DEPTH = 3'd4;

  reg  [ 7:0] props_accepted;
  reg  [ 2:0] props_level;
  reg         props_tracking;
  reg  [ 2:0] props_track_pos;
  reg  [31:0] props_track_addr;
  reg  [ 7:0] props_track_count;
  reg  [ 7:0] props_track_num;
  reg         props_refuse_seen;
  reg         props_push_seen;

  // A push in the cycle a job starts is judged against the queue after the start
  wire        props_pop = props_level != 3'd0 && job_ready;
  wire        props_room = props_level != DEPTH || props_pop;
  wire        props_accept = push_valid && props_room && !push_block && push_count != 8'd0;
  wire [ 7:0] props_head_num = props_accepted - {5'd0, props_level};

  // Follow the reference queue and one accepted job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      props_accepted  <= 8'd0;
      props_level     <= 3'd0;
      props_tracking  <= 1'b0;
      props_track_pos <= 3'd0;
    end else begin
      if (props_accept) props_accepted <= props_accepted + 1'b1;
      if (clr) begin
        props_level    <= 3'd0;
        props_tracking <= 1'b0;
      end else begin
        props_level <= props_level + props_accept - props_pop;
        if (props_tracking && props_pop) begin
          if (props_track_pos == 3'd0) props_tracking <= 1'b0;
          else props_track_pos <= props_track_pos - 1'b1;
        end
        if (props_accept && track_en && !props_tracking) begin
          props_tracking    <= 1'b1;
          props_track_pos   <= props_level - props_pop;
          props_track_addr  <= push_addr;
          props_track_count <= push_count;
          props_track_num   <= props_accepted;
        end
      end
    end
  end

  // Remember whether the previous cycle pushed and was refused
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      props_push_seen   <= 1'b0;
      props_refuse_seen <= 1'b0;
    end else begin
      props_push_seen   <= push_valid;
      props_refuse_seen <= push_valid && !props_accept;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin

      // Check refusals and the error pulse
      assert (push_err == props_refuse_seen);

      if (!clr) begin

        // Check the level and the head against the reference
        assert (props_level <= DEPTH);
        assert (qlevel == props_level);
        assert (job_valid == (props_level != 3'd0));
        if (job_valid) assert (job_num == props_head_num);

        // Check the followed job leaves intact and in its place
        assert (!props_tracking || props_track_pos < props_level);
        if (props_tracking && job_valid && props_track_pos == 3'd0) begin
          assert (job_addr == props_track_addr);
          assert (job_count == props_track_count);
          assert (job_num == props_track_num);
        end
      end
    end
  end

endmodule
