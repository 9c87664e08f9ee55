// DMA read engine properties

module wf_rdr_dma_rd_props (
    input wire        clk,
    input wire        rst_n,
    input wire        cmd_fire,
    input wire [31:0] cmd_addr,
    input wire [ 7:0] cmd_beats,
    input wire [ 1:0] cmd_dest,
    input wire [31:0] araddr,
    input wire [ 7:0] arlen,
    input wire        arvalid,
    input wire        arready,
    input wire [63:0] rdata,
    input wire        rvalid,
    input wire        rready,
    input wire        rlast,
    input wire        buf_room,
    input wire        deliver_fire,
    input wire [63:0] deliver_data,
    input wire [ 1:0] deliver_dest,
    input wire        deliver_last,
    input wire        dma_rd_idle
);

  localparam integer QUEUE = 8;

  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // Accepted commands in order. The harness keeps addresses in the low 16 KiB, so only beat
  // address bits 13:3 are stored.
  reg [10:0] queue_addr[0:QUEUE-1];
  reg [7:0] queue_beats[0:QUEUE-1];
  reg [1:0] queue_dest[0:QUEUE-1];
  reg [2:0] queue_in;
  reg [2:0] issue_cmd;
  reg [7:0] issue_done;
  reg [2:0] deliver_cmd;
  reg [7:0] deliver_done;
  reg [7:0] delivered;
  reg [4:0] bursts;
  reg [7:0] received;

  wire [7:0] burst_beats = arlen + 8'd1;
  wire [7:0] issue_left = queue_beats[issue_cmd] - issue_done;
  wire [7:0] deliver_left = queue_beats[deliver_cmd] - deliver_done;
  reg [11:0] issue_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_in     <= 3'd0;
      issue_cmd    <= 3'd0;
      issue_done   <= 8'd0;
      deliver_cmd  <= 3'd0;
      deliver_done <= 8'd0;
      delivered    <= 8'd0;
      bursts       <= 5'd0;
      received     <= 8'd0;
    end else begin
      if (cmd_fire) begin
        queue_addr[queue_in]  <= cmd_addr[13:3];
        queue_beats[queue_in] <= cmd_beats;
        queue_dest[queue_in]  <= cmd_dest;
        queue_in <= queue_in + 3'd1;
      end
      if (ar_fire) begin
        issue_next <= araddr[14:3] + {4'd0, burst_beats};
        if (burst_beats == issue_left) begin
          issue_cmd  <= issue_cmd + 3'd1;
          issue_done <= 8'd0;
        end else begin
          issue_done <= issue_done + burst_beats;
        end
      end
      if (deliver_fire) begin
        delivered <= delivered + 8'd1;
        if (deliver_last) begin
          deliver_cmd  <= deliver_cmd + 3'd1;
          deliver_done <= 8'd0;
        end else begin
          deliver_done <= deliver_done + 8'd1;
        end
      end
      if (r_fire) received <= received + 8'd1;
      bursts <= bursts + ar_fire - (r_fire && rlast);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef PROVE_ADDRESS
      // Bursts of at most 16 beats that stay inside one 4 KiB page
      if (ar_fire) begin
        assert (arlen <= 8'd15);
        assert ({1'b0, araddr[11:3]} + {2'b00, arlen} <= 10'd511);
      end

      // Bursts follow the commands in order, each starting where the last ended, and a
      // command's bursts add up to exactly its beats
      if (ar_fire) begin
        assert (issue_cmd != queue_in);
        assert (araddr[31:15] == 17'd0 && araddr[2:0] == 3'd0);
        if (issue_done == 8'd0) assert (araddr[14:3] == {1'b0, queue_addr[issue_cmd]});
        else assert (araddr[14:3] == issue_next);
        assert (burst_beats <= issue_left);
      end

`endif

`ifdef PROVE_DATA
      // At most 8 read bursts outstanding
      assert (bursts <= 5'd8);

      // Every beat returned is taken into the buffer
      if (r_fire) assert (buf_room);

      // Beats are delivered in arrival order, none lost or repeated, each with the
      // destination of its command and LAST on exactly its final beat
      if (deliver_fire) begin
        assert (deliver_cmd != queue_in);
        assert (deliver_data == {56'd0, delivered});
        assert (delivered < received);
        assert (deliver_dest == queue_dest[deliver_cmd]);
        assert (deliver_last == (deliver_left == 8'd1));
      end

      // Idle only once every accepted beat has been delivered
      if (dma_rd_idle) assert (deliver_cmd == queue_in && delivered == received);
`endif
    end
  end

endmodule
