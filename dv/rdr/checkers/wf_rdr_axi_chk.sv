// Radar AXI4 master port checker
`timescale 1ns / 1ps

module wf_rdr_axi_chk #(
    parameter int RELEASE_EDGES = 3
) (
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

  `include "wf_rdr_params.vh"

  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("AXI checker at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_rdr_axi_chk: ERROR %s", cycle, text);
  endfunction

  // Count edges since rst_n rose
  int edges_high = 0;
  wire out_of_reset = edges_high >= RELEASE_EDGES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_high <= 0;
    else if (edges_high < RELEASE_EDGES) edges_high <= edges_high + 1;
  end

  // Hold requests until accepted
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else report("AR dropped or changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else report("AW dropped or changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else report("W dropped or changed before WREADY");

  // Check the shape and attributes of one request
  function automatic void check_request(input string channel, input logic [3:0] id,
                                        input logic [31:0] addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst,
                                        input logic lock, input logic [3:0] cache,
                                        input logic [2:0] prot);
    if (burst != 2'b01) report($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (size != 3'd3) report($sformatf("%s size %0d is not 3", channel, size));
    if (len > 8'(RDR_BURST_MAX - 1)) report($sformatf("%s has %0d beats", channel, len + 1));
    if (addr[2:0] != 0) report($sformatf("%s address %08h is not 8-byte aligned", channel, addr));
    if ({1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd8 > 13'h1000)
      report($sformatf("%s burst at %08h of %0d beats crosses 4 KiB", channel, addr, len + 1));
    if (id != 0) report($sformatf("%s id %0h is not 0", channel, id));
    if (lock != 0) report($sformatf("%s lock is set", channel));
    if (cache != 4'b0010) report($sformatf("%s cache %b is not 0010", channel, cache));
    if (prot != 0) report($sformatf("%s prot %b is not 0", channel, prot));
  endfunction

  // Bursts and beats in flight
  int rd_outstanding;
  int wr_outstanding;
  int w_beat;
  int aw_beats[$];
  int w_bursts[$];

  wire ar_fire = arvalid && arready;
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire r_fire = rvalid && rready;
  wire b_fire = bvalid && bready;

  // Pair write bursts with their data in order. The data of a burst may come ahead of its
  // address, so burst lengths are matched once both sides have been seen.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding = 0;
      wr_outstanding = 0;
      w_beat = 0;
      aw_beats.delete();
      w_bursts.delete();
    end else begin

      // Level rules of the master, from the counts before this edge
      if (out_of_reset && !bready) report("BREADY low outside reset");
      if (rd_outstanding != 0 && !rready)
        report($sformatf("RREADY low with %0d reads outstanding", rd_outstanding));

      if (ar_fire)
        check_request("AR", arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot);
      if (aw_fire)
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot);
      if (wvalid && wstrb != 8'hFF) report($sformatf("WSTRB %02h is not FF", wstrb));

      // Write data bursts
      if (w_fire) begin
        w_beat++;
        if (wlast) begin
          w_bursts.push_back(w_beat);
          w_beat = 0;
        end else if (w_beat == RDR_BURST_MAX) begin
          report($sformatf("no WLAST after %0d beats", RDR_BURST_MAX));
        end
      end
      if (aw_fire) aw_beats.push_back(int'(awlen) + 1);
      while (aw_beats.size() != 0 && w_bursts.size() != 0) begin
        int want;
        int got;
        want = aw_beats.pop_front();
        got  = w_bursts.pop_front();
        if (want != got) report($sformatf("WLAST after %0d beats of a %0d-beat burst", got, want));
      end
      if (w_bursts.size() > RDR_OUTSTANDING)
        report($sformatf("%0d write data bursts ahead of their addresses", w_bursts.size()));

      // Outstanding bursts
      if (ar_fire) rd_outstanding++;
      if (r_fire && rlast) begin
        if (rd_outstanding == 0) report("read beat with no read outstanding");
        else rd_outstanding--;
      end
      if (aw_fire) wr_outstanding++;
      if (b_fire) begin
        if (wr_outstanding == 0) report("write response with no write outstanding");
        else wr_outstanding--;
      end
      if (rd_outstanding > RDR_OUTSTANDING)
        report($sformatf("%0d read bursts outstanding", rd_outstanding));
      if (wr_outstanding > RDR_OUTSTANDING)
        report($sformatf("%0d write bursts outstanding", wr_outstanding));
    end
  end

endmodule
