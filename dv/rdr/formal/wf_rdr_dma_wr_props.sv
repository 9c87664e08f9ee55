// DMA write engine properties

module wf_rdr_dma_wr_props (
    input wire        clk,
    input wire        rst_n,
    input wire        cmd_fire,
    input wire [ 1:0] cmd_src,
    input wire [31:0] cmd_addr,
    input wire [ 7:0] cmd_beats,
    input wire        held_beat,
    input wire [31:0] awaddr,
    input wire [ 7:0] awlen,
    input wire        awvalid,
    input wire        awready,
    input wire [63:0] wdata,
    input wire        wlast,
    input wire        wvalid,
    input wire        wready,
    input wire        bvalid,
    input wire        bready,
    input wire        dma_wr_idle
);

  localparam integer QUEUE = 16;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;

  // Accepted commands in order, and the lengths of addressed bursts awaiting their beats
  reg [31:0] queue_addr[0:QUEUE-1];
  reg [7:0] queue_beats[0:QUEUE-1];
  reg [1:0] queue_src[0:QUEUE-1];
  reg [3:0] queue_in;
  reg [3:0] aw_cmd;
  reg [7:0] aw_done;
  reg [3:0] w_cmd;
  reg [7:0] w_done;
  reg [3:0] len_queue[0:QUEUE-1];
  reg [3:0] len_in;
  reg [3:0] len_out;
  reg [3:0] w_beat;
  reg [7:0] held;
  reg [7:0] addressed;
  reg [4:0] outstanding;
  reg [7:0] sent[0:2];

  wire [7:0] burst_beats = awlen + 8'd1;
  wire [7:0] aw_left = queue_beats[aw_cmd] - aw_done;
  wire [7:0] w_left = queue_beats[w_cmd] - w_done;
  wire [31:0] aw_expect = queue_addr[aw_cmd] + {21'd0, aw_done, 3'd0};
  wire [1:0] w_src = wdata[63:62];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_in    <= 4'd0;
      aw_cmd      <= 4'd0;
      aw_done     <= 8'd0;
      w_cmd       <= 4'd0;
      w_done      <= 8'd0;
      len_in      <= 4'd0;
      len_out     <= 4'd0;
      w_beat      <= 4'd0;
      held        <= 8'd0;
      addressed   <= 8'd0;
      outstanding <= 5'd0;
      sent[0]     <= 8'd0;
      sent[1]     <= 8'd0;
      sent[2]     <= 8'd0;
    end else begin
      if (cmd_fire) begin
        queue_addr[queue_in]  <= cmd_addr;
        queue_beats[queue_in] <= cmd_beats;
        queue_src[queue_in]   <= cmd_src;
        queue_in <= queue_in + 4'd1;
      end
      if (aw_fire) begin
        len_queue[len_in] <= awlen[3:0];
        len_in <= len_in + 4'd1;
        addressed <= addressed + burst_beats;
        if (burst_beats == aw_left) begin
          aw_cmd  <= aw_cmd + 4'd1;
          aw_done <= 8'd0;
        end else begin
          aw_done <= aw_done + burst_beats;
        end
      end
      if (w_fire) begin
        sent[w_src] <= sent[w_src] + 8'd1;
        w_beat <= wlast ? 4'd0 : w_beat + 4'd1;
        if (wlast) len_out <= len_out + 4'd1;
        if (w_left == 8'd1) begin
          w_cmd  <= w_cmd + 4'd1;
          w_done <= 8'd0;
        end else begin
          w_done <= w_done + 8'd1;
        end
      end
      if (held_beat) held <= held + 8'd1;
      outstanding <= outstanding + aw_fire - b_fire;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef PROVE_ADDRESS
      // Bursts of at most 16 beats inside one 4 KiB page
      if (aw_fire) begin
        assert (awlen <= 8'd15);
        assert ({1'b0, awaddr[11:3]} + {2'b00, awlen} <= 10'd511);
      end

      // Bursts follow the commands in order, each starting where the last ended, and a
      // command's bursts add up to exactly its beats
      if (aw_fire) begin
        assert (aw_cmd != queue_in);
        assert (awaddr == aw_expect);
        assert (burst_beats <= aw_left);
      end
`endif

`ifdef PROVE_DATA
      // A burst is addressed only once all its data is held in the engine
      if (aw_fire) assert (addressed + burst_beats <= held);

      // Beats go out once each, in command order, each source's data in the order it was
      // taken, with WLAST on the last beat of every addressed burst
      if (w_fire) begin
        assert (w_cmd != queue_in);
        assert (len_out != len_in);
        assert (w_src == queue_src[w_cmd]);
        assert (wdata[7:0] == sent[w_src]);
        assert (wlast == (w_beat == len_queue[len_out]));
      end

      // Idle only once every command has sent all its beats and had its responses
      if (dma_wr_idle) assert (w_cmd == queue_in && aw_cmd == queue_in && outstanding == 5'd0);
`endif

`ifdef PROVE_OUTSTANDING
      // At most 8 write bursts outstanding
      assert (outstanding <= 5'd8);
`endif
    end
  end

endmodule
