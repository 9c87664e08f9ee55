// Gate-level reset test of the DMA

`timescale 1ns / 1ps

module tb_dma_reset;

  `include "wf_params.vh"
  `include "wf_ctx.vh"

  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg cmd_rd_valid;
  reg [RCMD_W-1:0] cmd_rd_cmd;
  wire dma_rd_ready;
  reg cmd_wr_valid;
  reg [WCMD_W-1:0] cmd_wr_cmd;
  wire dma_wr_ready;
  reg cmd_st_valid;
  reg [WCMD_W-1:0] cmd_st_cmd;
  wire dma_st_ready;
  wire dma_desc_valid;
  wire [4*AXI_DATA_W-1:0] dma_desc_data;
  wire dma_rd_err;
  wire [NPU_TAG_W-1:0] dma_rd_err_tag;
  wire dma_wr_done;
  wire dma_wr_done_err;
  wire [NPU_TAG_W-1:0] dma_wr_done_tag;
  wire dma_wr_done_status;
  reg cmd_flush;
  reg cmd_clear;
  wire dma_idle;
  reg [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  reg [SPAD_ACT_SLOTS-1:0] tok_act_full;
  reg [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  reg [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  wire [SPAD_ACT_SLOTS-1:0] dma_act_fill;
  wire [SPAD_ACT_SLOTS-1:0] dma_act_row;
  wire [SPAD_ACT_SLOTS-1:0] dma_act_release;
  wire [SPAD_WGT_SLOTS-1:0] dma_wgt_fill;
  wire dma_act_wr_valid;
  wire [2:0] dma_act_wr_bank;
  wire [SPAD_ACT_AW-1:0] dma_act_wr_addr;
  wire [SPAD_WORD_W-1:0] dma_act_wr_data;
  reg spad_dma_act_wr_ready;
  reg [SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  wire dma_wgt_wr_valid;
  wire [1:0] dma_wgt_wr_bank;
  wire [SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  wire [SPAD_WORD_W-1:0] dma_wgt_wr_data;
  reg spad_dma_wgt_wr_ready;
  reg [SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  wire dma_act_rd_valid;
  wire [2:0] dma_act_rd_bank;
  wire [SPAD_ACT_AW-1:0] dma_act_rd_addr;
  reg spad_dma_rd_ready;
  reg spad_dma_rd_data_valid;
  reg [SPAD_WORD_W-1:0] spad_dma_rd_data;
  wire [AXI_ID_W-1:0] awid;
  wire [AXI_ADDR_W-1:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire awvalid;
  reg awready;
  wire [AXI_DATA_W-1:0] wdata;
  wire [AXI_STRB_W-1:0] wstrb;
  wire wlast;
  wire wvalid;
  reg wready;
  reg [AXI_ID_W-1:0] bid;
  reg [1:0] bresp;
  reg bvalid;
  wire bready;
  wire [AXI_ID_W-1:0] arid;
  wire [AXI_ADDR_W-1:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arlock;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire arvalid;
  reg arready;
  reg [AXI_ID_W-1:0] rid;
  reg [AXI_DATA_W-1:0] rdata;
  reg [1:0] rresp;
  reg rlast;
  reg rvalid;
  wire rready;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_dma dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_rd_valid          (cmd_rd_valid),
      .cmd_rd_cmd            (cmd_rd_cmd),
      .dma_rd_ready          (dma_rd_ready),
      .cmd_wr_valid          (cmd_wr_valid),
      .cmd_wr_cmd            (cmd_wr_cmd),
      .dma_wr_ready          (dma_wr_ready),
      .cmd_st_valid          (cmd_st_valid),
      .cmd_st_cmd            (cmd_st_cmd),
      .dma_st_ready          (dma_st_ready),
      .dma_desc_valid        (dma_desc_valid),
      .dma_desc_data         (dma_desc_data),
      .dma_rd_err            (dma_rd_err),
      .dma_rd_err_tag        (dma_rd_err_tag),
      .dma_wr_done           (dma_wr_done),
      .dma_wr_done_err       (dma_wr_done_err),
      .dma_wr_done_tag       (dma_wr_done_tag),
      .dma_wr_done_status    (dma_wr_done_status),
      .cmd_flush             (cmd_flush),
      .cmd_clear             (cmd_clear),
      .dma_idle              (dma_idle),
      .tok_act_use           (tok_act_use),
      .tok_act_full          (tok_act_full),
      .tok_out_rows          (tok_out_rows),
      .tok_wgt_full          (tok_wgt_full),
      .dma_act_fill          (dma_act_fill),
      .dma_act_row           (dma_act_row),
      .dma_act_release       (dma_act_release),
      .dma_wgt_fill          (dma_wgt_fill),
      .dma_act_wr_valid      (dma_act_wr_valid),
      .dma_act_wr_bank       (dma_act_wr_bank),
      .dma_act_wr_addr       (dma_act_wr_addr),
      .dma_act_wr_data       (dma_act_wr_data),
      .spad_dma_act_wr_ready (spad_dma_act_wr_ready),
      .spad_dma_act_wr_done  (spad_dma_act_wr_done),
      .dma_wgt_wr_valid      (dma_wgt_wr_valid),
      .dma_wgt_wr_bank       (dma_wgt_wr_bank),
      .dma_wgt_wr_addr       (dma_wgt_wr_addr),
      .dma_wgt_wr_data       (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready (spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done  (spad_dma_wgt_wr_done),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (dma_act_rd_bank),
      .dma_act_rd_addr       (dma_act_rd_addr),
      .spad_dma_rd_ready     (spad_dma_rd_ready),
      .spad_dma_rd_data_valid(spad_dma_rd_data_valid),
      .spad_dma_rd_data      (spad_dma_rd_data),
      .awid                  (awid),
      .awaddr                (awaddr),
      .awlen                 (awlen),
      .awsize                (awsize),
      .awburst               (awburst),
      .awlock                (awlock),
      .awcache               (awcache),
      .awprot                (awprot),
      .awvalid               (awvalid),
      .awready               (awready),
      .wdata                 (wdata),
      .wstrb                 (wstrb),
      .wlast                 (wlast),
      .wvalid                (wvalid),
      .wready                (wready),
      .bid                   (bid),
      .bresp                 (bresp),
      .bvalid                (bvalid),
      .bready                (bready),
      .arid                  (arid),
      .araddr                (araddr),
      .arlen                 (arlen),
      .arsize                (arsize),
      .arburst               (arburst),
      .arlock                (arlock),
      .arcache               (arcache),
      .arprot                (arprot),
      .arvalid               (arvalid),
      .arready               (arready),
      .rid                   (rid),
      .rdata                 (rdata),
      .rresp                 (rresp),
      .rlast                 (rlast),
      .rvalid                (rvalid),
      .rready                (rready)
  );

  // Run the 80 MHz clock once reset is released
  initial begin
    clk = 1'b0;
    clk_run = 1'b0;
  end
  always #6.25 clk = clk_run & ~clk;

  // Count the bits of a value that are neither 0 nor 1
  function integer unknowns;
    input [4095:0] value;
    input integer width;
    integer index;
    begin
      unknowns = 0;
      for (index = 0; index < width; index = index + 1) begin
        if (value[index] !== 1'b0 && value[index] !== 1'b1) unknowns = unknowns + 1;
      end
    end
  endfunction

  // Require a control output to be known
  task check_known;
    input [8*32-1:0] name;
    input [4095:0] value;
    input integer width;
    begin
      if (unknowns(value, width) != 0) begin
        $display("gate reset: cycle %0d %0s has %0d unknown bits", cycle, name, unknowns(value, width));
        errors = errors + 1;
      end
    end
  endtask

  // Require a control output to hold its idle value
  task check_idle;
    input [8*32-1:0] name;
    input [4095:0] value;
    input [4095:0] expected;
    input integer width;
    begin
      check_known(name, value, width);
      if (unknowns(value, width) == 0 && value !== expected) begin
        $display("gate reset: cycle %0d %0s is %0h, expected %0h", cycle, name, value, expected);
        errors = errors + 1;
      end
    end
  endtask

  // Check every control output
  task check_controls;
    begin
      check_known("dma_rd_ready", dma_rd_ready, 1);
      check_known("dma_wr_ready", dma_wr_ready, 1);
      check_known("dma_st_ready", dma_st_ready, 1);
      check_idle("dma_desc_valid", dma_desc_valid, 1'b0, 1);
      check_idle("dma_rd_err", dma_rd_err, 1'b0, 1);
      check_idle("dma_wr_done", dma_wr_done, 1'b0, 1);
      check_idle("dma_idle", dma_idle, 1'b1, 1);
      check_idle("dma_act_fill", dma_act_fill, 4'd0, SPAD_ACT_SLOTS);
      check_idle("dma_act_row", dma_act_row, 4'd0, SPAD_ACT_SLOTS);
      check_idle("dma_act_release", dma_act_release, 4'd0, SPAD_ACT_SLOTS);
      check_idle("dma_wgt_fill", dma_wgt_fill, 2'd0, SPAD_WGT_SLOTS);
      check_idle("dma_act_wr_valid", dma_act_wr_valid, 1'b0, 1);
      check_idle("dma_wgt_wr_valid", dma_wgt_wr_valid, 1'b0, 1);
      check_idle("dma_act_rd_valid", dma_act_rd_valid, 1'b0, 1);
      check_idle("awvalid", awvalid, 1'b0, 1);
      check_idle("wvalid", wvalid, 1'b0, 1);
      check_known("bready", bready, 1);
      check_idle("arvalid", arvalid, 1'b0, 1);
      check_known("rready", rready, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    cmd_rd_valid = 1'b0;
    cmd_rd_cmd = {RCMD_W{1'bx}};
    cmd_wr_valid = 1'b0;
    cmd_wr_cmd = {WCMD_W{1'bx}};
    cmd_st_valid = 1'b0;
    cmd_st_cmd = {WCMD_W{1'bx}};
    cmd_flush = 1'b0;
    cmd_clear = 1'b0;
    tok_act_use = {(SPAD_ACT_SLOTS*SPAD_TICKET_W){1'b0}};
    tok_act_full = {SPAD_ACT_SLOTS{1'b0}};
    tok_out_rows = {(SPAD_ACT_SLOTS*SPAD_ROWS_W){1'b0}};
    tok_wgt_full = {SPAD_WGT_SLOTS{1'b0}};
    spad_dma_act_wr_ready = 1'b0;
    spad_dma_act_wr_done = {SPAD_ACT_BANKS{1'b0}};
    spad_dma_wgt_wr_ready = 1'b0;
    spad_dma_wgt_wr_done = {SPAD_WGT_BANKS{1'b0}};
    spad_dma_rd_ready = 1'b0;
    spad_dma_rd_data_valid = 1'b0;
    spad_dma_rd_data = {SPAD_WORD_W{1'bx}};
    awready = 1'b0;
    wready = 1'b0;
    bid = {AXI_ID_W{1'bx}};
    bresp = {2{1'bx}};
    bvalid = 1'b0;
    arready = 1'b0;
    rid = {AXI_ID_W{1'bx}};
    rdata = {AXI_DATA_W{1'bx}};
    rresp = {2{1'bx}};
    rlast = 1'bx;
    rvalid = 1'b0;

    // Keep the clock stopped so that only the reset clears the state
    $display("gate reset: holding reset for %0.1f ns from unknown state", RESET_TIME);
    #(RESET_TIME);
    check_controls;

    // Release reset, then start the clock
    rst_n = 1'b1;
    #1.0;
    clk_run = 1'b1;
    $display("gate reset: reset released");

    // Check the controls on every idle cycle
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls;
    end
    $display("gate reset: %0d idle cycles checked", IDLE_CYCLES);

    // Report unknown data outputs, which carry no meaning while idle
    unknown_bits = unknowns(dma_desc_data, (4*AXI_DATA_W));
    $display("gate reset: dma_desc_data has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_rd_err_tag, NPU_TAG_W);
    $display("gate reset: dma_rd_err_tag has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_wr_done_err, 1);
    $display("gate reset: dma_wr_done_err has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_wr_done_tag, NPU_TAG_W);
    $display("gate reset: dma_wr_done_tag has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_wr_done_status, 1);
    $display("gate reset: dma_wr_done_status has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_act_wr_bank, 3);
    $display("gate reset: dma_act_wr_bank has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_act_wr_addr, SPAD_ACT_AW);
    $display("gate reset: dma_act_wr_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_act_wr_data, SPAD_WORD_W);
    $display("gate reset: dma_act_wr_data has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_wgt_wr_bank, 2);
    $display("gate reset: dma_wgt_wr_bank has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_wgt_wr_addr, SPAD_WGT_AW);
    $display("gate reset: dma_wgt_wr_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_wgt_wr_data, SPAD_WORD_W);
    $display("gate reset: dma_wgt_wr_data has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_act_rd_bank, 3);
    $display("gate reset: dma_act_rd_bank has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(dma_act_rd_addr, SPAD_ACT_AW);
    $display("gate reset: dma_act_rd_addr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awid, AXI_ID_W);
    $display("gate reset: awid has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awaddr, AXI_ADDR_W);
    $display("gate reset: awaddr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awlen, 8);
    $display("gate reset: awlen has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awsize, 3);
    $display("gate reset: awsize has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awburst, 2);
    $display("gate reset: awburst has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awlock, 1);
    $display("gate reset: awlock has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awcache, 4);
    $display("gate reset: awcache has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(awprot, 3);
    $display("gate reset: awprot has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(wdata, AXI_DATA_W);
    $display("gate reset: wdata has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(wstrb, AXI_STRB_W);
    $display("gate reset: wstrb has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(wlast, 1);
    $display("gate reset: wlast has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arid, AXI_ID_W);
    $display("gate reset: arid has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(araddr, AXI_ADDR_W);
    $display("gate reset: araddr has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arlen, 8);
    $display("gate reset: arlen has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arsize, 3);
    $display("gate reset: arsize has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arburst, 2);
    $display("gate reset: arburst has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arlock, 1);
    $display("gate reset: arlock has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arcache, 4);
    $display("gate reset: arcache has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(arprot, 3);
    $display("gate reset: arprot has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
