// AXI4 master protocol checker

module wf_axi_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        awlock,
    input logic [ 3:0] awcache,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready,
    input logic [ 3:0] arid,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic        arlock,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready
);

  localparam int MAX_OUTSTANDING = 8;

  // Request channels hold until accepted
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else $error("wf_axi_chk: AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else $error("wf_axi_chk: AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("wf_axi_chk: W changed before WREADY");

  // Burst shape
  function automatic bit burst_ok(logic [31:0] addr, logic [7:0] len, logic [2:0] size,
                                  logic [1:0] burst);
    return (burst == 2'b01) && (size == 3'd3) && (len <= 8'd15) && (addr[2:0] == 3'd0) &&
        ({20'd0, addr[11:0]} + ((32'(len) + 32'd1) << 3) <= 32'd4096);
  endfunction

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> burst_ok(
      araddr, arlen, arsize, arburst
  ) && !arlock)
  else $error("wf_axi_chk: bad AR burst addr=%h len=%0d", araddr, arlen);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> burst_ok(
      awaddr, awlen, awsize, awburst
  ) && !awlock)
  else $error("wf_axi_chk: bad AW burst addr=%h len=%0d", awaddr, awlen);

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> (wstrb == 8'hff))
  else $error("wf_axi_chk: partial WSTRB %h", wstrb);

  // Quiet during reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else $error("wf_axi_chk: master active in reset");

  // Track outstanding transactions and write beats
  int  rd_outstanding;
  int  wr_outstanding;
  int  wr_data_done;
  int  w_beat;
  int  aw_lens                      [$];

  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding = 0;
      wr_outstanding = 0;
      wr_data_done   = 0;
      w_beat         = 0;
      aw_lens.delete();
    end else begin
      if (r_fire && rd_outstanding == 0) $error("wf_axi_chk: R beat with no read outstanding");
      if (b_fire && wr_data_done == 0) $error("wf_axi_chk: B with no completed write burst");
      if (w_fire) begin
        if (aw_lens.size() == 0) begin
          $error("wf_axi_chk: W beat before its address");
        end else begin
          if (wlast != (w_beat == aw_lens[0]))
            $error("wf_axi_chk: WLAST %0d on beat %0d of %0d", wlast, w_beat, aw_lens[0] + 1);
          if (w_beat == aw_lens[0]) begin
            void'(aw_lens.pop_front());
            w_beat = 0;
            wr_data_done++;
          end else begin
            w_beat++;
          end
        end
      end
      if (aw_fire) aw_lens.push_back(int'(awlen));
      if (ar_fire) rd_outstanding++;
      if (r_fire && rlast && rd_outstanding > 0) rd_outstanding--;
      if (aw_fire) wr_outstanding++;
      if (b_fire && wr_outstanding > 0) begin
        wr_outstanding--;
        if (wr_data_done > 0) wr_data_done--;
      end
      if (rd_outstanding > MAX_OUTSTANDING)
        $error("wf_axi_chk: %0d reads outstanding", rd_outstanding);
      if (wr_outstanding > MAX_OUTSTANDING)
        $error("wf_axi_chk: %0d writes outstanding", wr_outstanding);
    end
  end

endmodule

bind wf_dma wf_axi_chk u_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (awsize),
    .awburst(awburst),
    .awlock (awlock),
    .awcache(awcache),
    .awprot (awprot),
    .awvalid(awvalid),
    .awready(awready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .wvalid (wvalid),
    .wready (wready),
    .bvalid (bvalid),
    .bready (bready),
    .arid   (arid),
    .araddr (araddr),
    .arlen  (arlen),
    .arsize (arsize),
    .arburst(arburst),
    .arlock (arlock),
    .arcache(arcache),
    .arprot (arprot),
    .arvalid(arvalid),
    .arready(arready),
    .rlast  (rlast),
    .rvalid (rvalid),
    .rready (rready)
);
