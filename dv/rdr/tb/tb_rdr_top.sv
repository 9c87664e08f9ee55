// Radar chain top-level testbench
`timescale 1ns / 1ps

module tb_rdr_top;

  localparam realtime HalfPeriod = 6.25ns;
  localparam longint DefaultWatchdog = 2_000_000;
  localparam longint HeartbeatCycles = 100_000;

  logic clk = 0;
  logic rst_n;
  logic bus_rst_n;
  longint cycle = 0;
  longint watchdog = DefaultWatchdog;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // AXI
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic chirp_tick;
  logic irq;

  // Clock and cycle count
  always #(HalfPeriod) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Hold assertions off until one clock edge in reset has cleared the random initial state
  initial begin
    $assertoff;
    @(posedge clk iff !rst_n);
    #1ps $asserton;
  end

  // Report progress during long waits
  always @(posedge clk) begin
    if (cycle != 0 && cycle % HeartbeatCycles == 0)
      u_script.note($sformatf("running (%s)", u_script.current_line));
  end

  // Fail a hung case
  initial void'($value$plusargs("watchdog=%d", watchdog));
  always @(posedge clk) begin
    if (cycle == watchdog)
      u_script.finish_run($sformatf("watchdog expired at cycle %0d in %s", cycle,
                                    u_script.current_line));
  end

  wf_rdr_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .awid      (awid),
      .awaddr    (awaddr),
      .awlen     (awlen),
      .awsize    (awsize),
      .awburst   (awburst),
      .awlock    (awlock),
      .awcache   (awcache),
      .awprot    (awprot),
      .awvalid   (awvalid),
      .awready   (awready),
      .wdata     (wdata),
      .wstrb     (wstrb),
      .wlast     (wlast),
      .wvalid    (wvalid),
      .wready    (wready),
      .bid       (bid),
      .bresp     (bresp),
      .bvalid    (bvalid),
      .bready    (bready),
      .arid      (arid),
      .araddr    (araddr),
      .arlen     (arlen),
      .arsize    (arsize),
      .arburst   (arburst),
      .arlock    (arlock),
      .arcache   (arcache),
      .arprot    (arprot),
      .arvalid   (arvalid),
      .arready   (arready),
      .rid       (rid),
      .rdata     (rdata),
      .rresp     (rresp),
      .rlast     (rlast),
      .rvalid    (rvalid),
      .rready    (rready),
      .chirp_tick(chirp_tick),
      .irq       (irq)
  );

  wf_tb_apb_host u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  wf_rdr_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (bus_rst_n),
      .cycle  (cycle),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  wf_rdr_tb_frontend u_frontend (
      .clk       (clk),
      .cycle     (cycle),
      .chirp_tick(chirp_tick)
  );

  wf_rdr_axi_chk u_axi_chk (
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

  wf_apb_chk u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (pready),
      .pslverr(pslverr)
  );

  wf_rdr_tb_port_chk u_port_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .arvalid(arvalid),
      .awvalid(awvalid),
      .wvalid (wvalid),
      .rready (rready),
      .bready (bready),
      .irq    (irq)
  );

  wf_rdr_tb_script u_script (
      .clk      (clk),
      .cycle    (cycle),
      .irq      (irq),
      .rst_n    (rst_n),
      .bus_rst_n(bus_rst_n)
  );

endmodule
