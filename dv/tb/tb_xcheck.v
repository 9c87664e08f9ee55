// Four-state port check of the RTL from X
`timescale 1ns / 1ps

module tb_xcheck;

  localparam MEM_WORDS = 16384;
  localparam LATENCY = 4;
  localparam MAX_CYCLES = 200000;

  reg clk = 1'b0;
  reg rst_n;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [11:0] paddr = 12'h0;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire [3:0] awid;
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire awvalid;
  wire [63:0] wdata;
  wire [7:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;
  wire [3:0] arid;
  wire [31:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arlock;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire arvalid;
  wire rready;
  wire irq;

  reg awready = 1'b1;
  reg wready = 1'b1;
  reg bvalid = 1'b0;
  reg arready = 1'b1;
  reg rvalid = 1'b0;
  reg [63:0] rdata = 64'h0;
  reg rlast = 1'b0;

  reg [63:0] mem[0:MEM_WORDS-1];
  reg [8*256-1:0] image;
  integer cycle = 0;
  integer errors = 0;
  integer i;

  always #6.25 clk = ~clk;

  wf_npu_top u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (3'b000),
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
      .bid    (4'h0),
      .bresp  (2'b00),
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
      .rid    (4'h0),
      .rdata  (rdata),
      .rresp  (2'b00),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready),
      .irq    (irq)
  );

  task fail;
    input [8*80-1:0] text;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[%0d] ERROR %0s", cycle, text);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Check handshake and level outputs in every cycle, payloads only while valid. The checks
  // run at the falling edge, where the outputs hold the values the next rising edge takes.
  always @(negedge clk) begin
    if (^{pready, arvalid, awvalid, wvalid, rready, bready, irq} === 1'bx)
      fail("X or Z on a valid, ready or interrupt output");
    if (rst_n === 1'b0 && {pready, arvalid, awvalid, wvalid, rready, bready, irq} !== 7'b0)
      fail("valid, ready or interrupt output high in reset");
    if (arvalid === 1'b1 && ^{arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot} === 1'bx)
      fail("X on the read address channel while ARVALID");
    if (awvalid === 1'b1 && ^{awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot} === 1'bx)
      fail("X on the write address channel while AWVALID");
    if (wvalid === 1'b1 && ^{wdata, wstrb, wlast} === 1'bx)
      fail("X on the write data channel while WVALID");
    if (psel && penable && pready === 1'b1 && ^{prdata, pslverr} === 1'bx)
      fail("X on PRDATA or PSLVERR at an APB completion");
    if (cycle == MAX_CYCLES) begin
      fail("watchdog expired");
      finish_run;
    end
  end

  // Read slave: one burst at a time, LATENCY cycles after its address
  reg [31:0] rd_addr;
  reg [7:0] rd_left;
  integer rd_wait;
  reg rd_busy = 1'b0;

  always @(posedge clk) begin
    if (!rd_busy) begin
      arready <= 1'b1;
      rvalid  <= 1'b0;
      if (arvalid && arready) begin
        rd_busy <= 1'b1;
        arready <= 1'b0;
        rd_addr <= araddr;
        rd_left <= arlen;
        rd_wait <= LATENCY;
      end
    end else if (rd_wait != 0) begin
      rd_wait <= rd_wait - 1;
    end else if (!rvalid || rready) begin
      if (rvalid && rlast) begin
        rvalid  <= 1'b0;
        rd_busy <= 1'b0;
      end else begin
        rvalid  <= 1'b1;
        rdata   <= mem[rd_addr[16:3]];
        rlast   <= rd_left == 8'd0;
        rd_addr <= rd_addr + 32'd8;
        rd_left <= rd_left - 8'd1;
      end
    end
  end

  // Write slave: store beats, answer each burst once its last beat is in
  reg [31:0] wr_addr;
  integer responses = 0;

  always @(posedge clk) begin
    if (awvalid && awready) wr_addr <= awaddr;
    if (wvalid && wready) begin
      mem[wr_addr[16:3]] <= wdata;
      wr_addr <= wr_addr + 32'd8;
      if (wlast) responses = responses + 1;
    end
    if (bvalid && bready) begin
      responses = responses - 1;
      bvalid <= 1'b0;
    end else if (responses > 0) begin
      bvalid <= 1'b1;
    end
  end

  task apb;
    input write;
    input [11:0] addr;
    input [31:0] data;
    output [31:0] result;
    begin
      @(posedge clk);
      #1;
      psel   = 1'b1;
      pwrite = write;
      paddr  = addr;
      pwdata = data;
      pstrb  = 4'hF;
      @(posedge clk);
      #1;
      penable = 1'b1;
      @(posedge clk);
      while (pready !== 1'b1) @(posedge clk);
      result = prdata;
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task expect_read;
    input [11:0] addr;
    input [31:0] value;
    input [31:0] mask;
    reg [31:0] data;
    begin
      apb(1'b0, addr, 32'h0, data);
      if (^data === 1'bx || (data & mask) !== (value & mask)) begin
        $display("[%0d] ERROR APB read %03h = %08h, expected %08h under %08h", cycle, addr, data,
                 value, mask);
        errors = errors + 1;
      end else $display("[%0d] APB read %03h = %08h", cycle, addr, data);
    end
  endtask

  task finish_run;
    begin
      if (errors == 0) $display("[%0d] TEST PASSED", cycle);
      else $display("[%0d] TEST FAILED: %0d errors", cycle, errors);
      $finish;
    end
  endtask

  // Reset from X, read the registers, run one job and read its status
  reg [31:0] scratch;
  reg [31:0] desc;
  initial begin
    for (i = 0; i < MEM_WORDS; i = i + 1) mem[i] = 64'h0;
    if ($value$plusargs("image=%s", image)) $readmemh(image, mem);
    if (!$value$plusargs("desc=%h", desc)) desc = 32'h0;
    #3 rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    expect_read(12'h000, 32'h5746_4E50, 32'hFFFF_FFFF);
    expect_read(12'h004, 32'h0001_0000, 32'hFFFF_FFFF);
    expect_read(12'h008, 32'h0000_0100, 32'hFFFF_FFFF);
    expect_read(12'h00C, 32'h0, 32'hFFFF_FFFF);
    expect_read(12'h010, 32'h0, 32'hFFFF_FFFF);
    expect_read(12'h020, 32'h0, 32'hFFFF_FFFF);
    expect_read(12'h024, 32'h0, 32'hFFFF_FFFF);
    expect_read(12'h030, 32'h0000_0804, 32'hFFFF_FFFF);
    expect_read(12'h034, 32'h2030_0400, 32'hFFFF_FFFF);
    expect_read(12'h038, 32'h2448_1088, 32'hFFFF_FFFF);
    if (desc != 0) begin
      apb(1'b1, 12'h014, 32'hF, scratch);
      apb(1'b1, 12'h008, 32'h101, scratch);
      apb(1'b1, 12'h018, desc, scratch);
      apb(1'b1, 12'h01C, 32'h1, scratch);
      while (irq !== 1'b1) @(posedge clk);
      $display("[%0d] irq high", cycle);
      expect_read(12'h010, 32'h1, 32'hF);
      expect_read(12'h024, 32'h1, 32'hFFFF_FFFF);
      expect_read(12'h00C, 32'h0, 32'h77);
    end
    repeat (20) @(posedge clk);
    finish_run;
  end

endmodule
