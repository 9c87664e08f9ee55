// DMA read bookkeeping properties

module wf_dma_rd_props (
    input wire         clk,
    input wire         rst_n,
    input wire [ 31:0] araddr,
    input wire         arvalid,
    input wire         arready,
    input wire [ 63:0] rdata,
    input wire         rvalid,
    input wire         rready,
    input wire         rlast,
    input wire         rbuf_room,
    input wire         read_idle,
    input wire [  7:0] stores_done,
    input wire         act_fire,
    input wire [ 63:0] act_data,
    input wire         wgt_fire,
    input wire [ 63:0] wgt_data,
    input wire         desc_valid,
    input wire [255:0] desc_data,
    input wire [  3:0] outstanding,
    input wire         rd_err,
    input wire [  3:0] rd_err_tag,
    input wire         wr_err,
    input wire [  3:0] wr_err_tag,
    input wire         track_en
);

  localparam [1:0] KIND_DESC = 2'd0;
  localparam [1:0] KIND_WGT = 2'd1;

  // Bursts between the address handshake and the last beat
  reg [4:0] props_bursts;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;
  always @(posedge clk) begin
    if (!rst_n) props_bursts <= 5'd0;
    else props_bursts <= props_bursts + ar_fire - (r_fire && rlast);
  end

  // Earliest error tag so far, and whether an address was presented last cycle
  wire       props_stop_valid;
  wire [3:0] props_stop_tag;
  wire       props_ar_seen;
  wire [3:0] ar_gap = araddr[21:18] - props_stop_tag;

  wf_dma_stop_ref u_stop_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_err    (rd_err),
      .rd_err_tag(rd_err_tag),
      .wr_err    (wr_err),
      .wr_err_tag(wr_err_tag),
      .addr_valid(arvalid),
      .stop_valid(props_stop_valid),
      .stop_tag  (props_stop_tag),
      .addr_seen (props_ar_seen)
  );

  // Follow one beat from the bus to its destination
  reg         props_tracking;
  reg         props_arrived;
  reg  [11:0] props_num;
  reg  [ 1:0] props_kind;
  reg  [11:0] props_received;

  // Collect every word delivered this cycle with its destination
  wire        hit_act = act_fire && (act_data[11:0] == props_num);
  wire        hit_wgt = wgt_fire && (wgt_data[11:0] == props_num);
  reg         hit_desc;
  reg  [ 2:0] hits;
  integer     lane;
  always @(*) begin
    hit_desc = 1'b0;
    for (lane = 0; lane < 4; lane = lane + 1)
      if (desc_valid && desc_data[lane*64+:12] == props_num) hit_desc = 1'b1;
    hits = {2'b00, hit_act} + {2'b00, hit_wgt} + {2'b00, hit_desc};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      props_tracking <= 1'b0;
      props_arrived  <= 1'b0;
      props_received <= 12'd0;
    end else begin
      if (r_fire) props_received <= props_received + 12'd1;
      if (r_fire && track_en && !props_tracking) begin
        props_tracking <= 1'b1;
        props_num      <= rdata[11:0];
        props_kind     <= rdata[63:62];
      end
      if (props_tracking && hits != 3'd0) props_arrived <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Read bursts outstanding never pass 8, on the bus and in the engine
      assert (props_bursts <= 5'd8);
      assert (outstanding <= 4'd8);

      // A beat is always taken into the buffer
      if (r_fire) assert (rbuf_room);

      // No address of the failing layer or a later one is raised after an error response
      if (arvalid && !props_ar_seen && props_stop_valid) assert (ar_gap[3]);

      // A load address waits for the stores of its fence
      if (ar_fire && araddr[31:30] != KIND_DESC && araddr[31:30] != KIND_WGT)
        assert (!(stores_done - araddr[29:22] >= 8'h80));

      // Every delivered word is a beat that arrived
      if (act_fire) assert (act_data[11:0] < props_received);
      if (wgt_fire) assert (wgt_data[11:0] < props_received);
      for (lane = 0; lane < 4; lane = lane + 1)
        if (desc_valid) assert (desc_data[lane*64+:12] < props_received);

      // The followed beat reaches the port of its kind exactly once
      if (props_tracking) begin
        assert (hits <= 3'd1);
        if (props_arrived) assert (hits == 3'd0);
        if (hit_desc) assert (props_kind == KIND_DESC);
        if (hit_wgt) assert (props_kind == KIND_WGT);
        if (hit_act) assert (props_kind != KIND_DESC && props_kind != KIND_WGT);
        if (read_idle) assert (props_arrived || hits != 3'd0);
      end
    end
  end

endmodule
