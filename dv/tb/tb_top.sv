// Wilberforce-NPU top-level testbench
`timescale 1ns / 1ps

module tb_top;

  localparam realtime HalfPeriod = 6.25ns;
  localparam longint DefaultMaxCycles = 2_000_000;

  logic clk = 0;
  logic rst_n;
  longint cycle = 0;
  longint max_cycles = DefaultMaxCycles;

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
  logic irq;

  // Radar port
  logic dsp_valid;
  logic [31:0] dsp_addr;
  logic [63:0] dsp_data;

  // Clock and cycle count
  always #(HalfPeriod) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Hold assertions off until one clock edge in reset has cleared the random initial state,
  // because a synchronized reset that starts low never gives its flops an edge.
  initial begin
    $assertoff;
    @(posedge clk iff !rst_n);
    #1ps $asserton;
  end

  // Dump waves with +waves when the build has tracing
  initial begin
    string out_dir = ".";
    if ($test$plusargs("waves")) begin
      void'($value$plusargs("out=%s", out_dir));
      $dumpfile({out_dir, "/waves.fst"});
      $dumpvars(1, tb_top);
    end
  end

  // Report progress during long waits
  localparam longint HeartbeatCycles = 100_000;
  always @(posedge clk) begin
    if (cycle != 0 && cycle % HeartbeatCycles == 0) u_script.note("running");
  end

  // Stop a hung test
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  always @(posedge clk) begin
    if (cycle == max_cycles) u_script.finish_run($sformatf("watchdog expired at cycle %0d", cycle));
  end

  wf_npu_top u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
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
      .bid    (bid),
      .bresp  (bresp),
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
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready),
      .irq    (irq)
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

  wf_tb_axi_mem u_mem (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle    (cycle),
      .awid     (awid),
      .awaddr   (awaddr),
      .awlen    (awlen),
      .awsize   (awsize),
      .awburst  (awburst),
      .awlock   (awlock),
      .awcache  (awcache),
      .awprot   (awprot),
      .awvalid  (awvalid),
      .awready  (awready),
      .wdata    (wdata),
      .wstrb    (wstrb),
      .wlast    (wlast),
      .wvalid   (wvalid),
      .wready   (wready),
      .bid      (bid),
      .bresp    (bresp),
      .bvalid   (bvalid),
      .bready   (bready),
      .arid     (arid),
      .araddr   (araddr),
      .arlen    (arlen),
      .arsize   (arsize),
      .arburst  (arburst),
      .arlock   (arlock),
      .arcache  (arcache),
      .arprot   (arprot),
      .arvalid  (arvalid),
      .arready  (arready),
      .rid      (rid),
      .rdata    (rdata),
      .rresp    (rresp),
      .rlast    (rlast),
      .rvalid   (rvalid),
      .rready   (rready),
      .dsp_valid(dsp_valid),
      .dsp_addr (dsp_addr),
      .dsp_data (dsp_data)
  );

  wf_tb_radar u_radar (
      .clk      (clk),
      .cycle    (cycle),
      .dsp_valid(dsp_valid),
      .dsp_addr (dsp_addr),
      .dsp_data (dsp_data)
  );

  wf_tb_wr_mon u_mon (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (pready),
      .pslverr(pslverr),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wvalid (wvalid),
      .wready (wready),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .araddr (araddr),
      .arlen  (arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready),
      .irq    (irq)
  );

  wf_tb_job_chk u_jobs (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq)
  );

  wf_tb_err_mon u_err_mon (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awvalid(awvalid),
      .awready(awready),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .araddr (araddr),
      .arlen  (arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  wf_tb_script u_script (
      .clk  (clk),
      .cycle(cycle),
      .irq  (irq),
      .rst_n(rst_n)
  );

endmodule
