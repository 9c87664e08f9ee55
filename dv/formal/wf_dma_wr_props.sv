// DMA write bookkeeping properties

module wf_dma_wr_props (
    input wire        clk,
    input wire        rst_n,
    input wire        cmd_take,
    input wire [31:0] awaddr,
    input wire [ 7:0] awlen,
    input wire        awvalid,
    input wire        awready,
    input wire [11:0] aw_first,
    input wire [11:0] wdata,
    input wire        wlast,
    input wire        wvalid,
    input wire        wready,
    input wire        bvalid,
    input wire        bready,
    input wire [ 1:0] bresp,
    input wire        b_matched,
    input wire        write_idle,
    input wire        done,
    input wire [ 7:0] stores_done,
    input wire [ 3:0] outstanding,
    input wire        rd_err,
    input wire [ 3:0] rd_err_tag
);

  localparam integer QUEUE = 16;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;

  // Addressed bursts in order: length, tile number, kind, tag and first word
  reg [3:0] props_len[0:QUEUE-1];
  reg [7:0] props_num[0:QUEUE-1];
  reg props_tile[0:QUEUE-1];
  reg [3:0] props_tag[0:QUEUE-1];
  reg [11:0] props_first[0:QUEUE-1];
  reg [3:0] props_aw_ptr;
  reg [3:0] props_w_ptr;
  reg [3:0] props_b_ptr;
  reg [4:0] props_unanswered;
  reg [4:0] props_unwritten;
  reg [3:0] props_beat;
  reg [7:0] props_cmds;
  reg [7:0] props_dones;

  always @(posedge clk) begin
    if (!rst_n) begin
      props_aw_ptr     <= 4'd0;
      props_w_ptr      <= 4'd0;
      props_b_ptr      <= 4'd0;
      props_unanswered <= 5'd0;
      props_unwritten  <= 5'd0;
      props_beat       <= 4'd0;
      props_cmds       <= 8'd0;
      props_dones      <= 8'd0;
    end else begin
      if (aw_fire) begin
        props_len[props_aw_ptr]   <= awlen[3:0];
        props_num[props_aw_ptr]   <= awaddr[31:24];
        props_tile[props_aw_ptr]  <= !awaddr[23];
        props_tag[props_aw_ptr]   <= awaddr[22:19];
        props_first[props_aw_ptr] <= aw_first;
        props_aw_ptr              <= props_aw_ptr + 4'd1;
      end
      if (w_fire) begin
        props_beat <= wlast ? 4'd0 : props_beat + 4'd1;
        if (wlast) props_w_ptr <= props_w_ptr + 4'd1;
      end
      if (b_fire) props_b_ptr <= props_b_ptr + 4'd1;
      props_unanswered <= props_unanswered + aw_fire - b_fire;
      props_unwritten  <= props_unwritten + aw_fire - (w_fire && wlast);
      if (cmd_take) props_cmds <= props_cmds + 8'd1;
      if (done) props_dones <= props_dones + 8'd1;
    end
  end

  // Earliest error tag so far, and whether an address was presented last cycle
  wire       props_stop_valid;
  wire [3:0] props_stop_tag;
  wire       props_aw_seen;
  wire       wr_err = b_fire && (bresp != 2'b00);
  wire [3:0] wr_err_tag = props_tag[props_b_ptr];
  wire [3:0] aw_gap = awaddr[22:19] - props_stop_tag;

  wf_dma_stop_ref u_stop_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_err    (rd_err),
      .rd_err_tag(rd_err_tag),
      .wr_err    (wr_err),
      .wr_err_tag(wr_err_tag),
      .addr_valid(awvalid),
      .stop_valid(props_stop_valid),
      .stop_tag  (props_stop_tag),
      .addr_seen (props_aw_seen)
  );

  // Tile number of the oldest burst without a response
  wire [7:0] oldest_num = props_num[props_b_ptr];
  wire oldest_tile = props_tile[props_b_ptr];
  wire [7:0] oldest_ahead = oldest_num - stores_done;
  wire [7:0] new_ahead = awaddr[31:24] - stores_done;

  always @(posedge clk) begin
    if (rst_n) begin
      // Write bursts outstanding never pass 8, on the bus and in the engine
      assert (props_unanswered <= 5'd8);
      assert (outstanding <= 4'd8);

      // Every beat belongs to an addressed burst and the last one carries wlast
      if (w_fire) begin
        assert (props_unwritten != 5'd0);
        assert (wlast == (props_beat == props_len[props_w_ptr]));
      end

      // Each beat carries its own buffered word, so dropped bursts left exactly theirs
      if (w_fire) assert (wdata == props_first[props_w_ptr] + {8'd0, props_beat});

      // No address of the failing layer or a later one is raised after an error response
      if (awvalid && !props_aw_seen && props_stop_valid) assert (aw_gap[3]);

      // Every response is matched to a burst waiting for it
      if (b_fire) assert (b_matched);

      // Each command completes at most once, and every one when no error has
      // dropped any
      assert (props_dones <= props_cmds);
      if (write_idle && !props_stop_valid) assert (props_dones + done == props_cmds);

      // A tile store is counted only after every burst of it has its response
      if (aw_fire && !awaddr[23]) assert (new_ahead < 8'h80);
      if (props_unanswered != 5'd0 && oldest_tile) assert (oldest_ahead < 8'h80);
    end
  end

endmodule
