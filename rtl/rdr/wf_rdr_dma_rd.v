// Radar DMA read engine

module wf_rdr_dma_rd (
    clk,
    rst_n,
    seq_clear,
    seq_dma_flush,
    seq_rd_valid,
    dma_rd_ready,
    seq_rd_addr,
    seq_rd_beats,
    seq_rd_dest,
    dma_rd_data_valid,
    dma_rd_data,
    dma_rd_data_dest,
    dma_rd_data_last,
    seq_rd_data_ready,
    win_rd_data_ready,
    dma_rd_err,
    dma_rd_err_dest,
    dma_rd_idle,
    araddr,
    arlen,
    arvalid,
    arready,
    rdata,
    rresp,
    rlast,
    rvalid,
    rready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire seq_clear;
  input wire seq_dma_flush;
  input wire seq_rd_valid;
  output wire dma_rd_ready;
  input wire [RDR_AXI_ADDR_W-1:0] seq_rd_addr;
  input wire [RDR_CMD_BEATS_W-1:0] seq_rd_beats;
  input wire [1:0] seq_rd_dest;
  output wire dma_rd_data_valid;
  output wire [RDR_AXI_DATA_W-1:0] dma_rd_data;
  output wire [1:0] dma_rd_data_dest;
  output wire dma_rd_data_last;
  input wire seq_rd_data_ready;
  input wire win_rd_data_ready;
  output reg dma_rd_err;
  output reg [1:0] dma_rd_err_dest;
  output wire dma_rd_idle;
  output reg [RDR_AXI_ADDR_W-1:0] araddr;
  output reg [7:0] arlen;
  output reg arvalid;
  input wire arready;
  input wire [RDR_AXI_DATA_W-1:0] rdata;
  input wire [1:0] rresp;
  input wire rlast;
  input wire rvalid;
  output reg rready;

  // Data buffer of 256 beats on two 256 x 32 two-port macros. Every outstanding burst
  // holds 16 places, whatever its length, and a burst is issued only while 16 more are
  // free, so every beat returned has a place and RREADY stays high.
  localparam integer BUF_DEPTH = 256;
  localparam integer BUF_LEVEL_W = 9;
  localparam integer BUF_ISSUE = BUF_DEPTH - RDR_BURST_MAX;
  localparam [BUF_LEVEL_W:0] BUF_ISSUE_MAX = BUF_ISSUE[BUF_LEVEL_W:0];
  localparam integer CMD_W = 2 + RDR_CMD_BEATS_W + RDR_AXI_ADDR_W;
  localparam integer DELIVER_W = 2 + RDR_CMD_BEATS_W;
  localparam integer BURST_W = 5;
  localparam integer PAGE_LSB = 12;
  localparam integer PAGE_W = RDR_AXI_ADDR_W - PAGE_LSB;
  localparam integer BEAT_LSB = 3;
  localparam integer OFFSET_W = PAGE_LSB - BEAT_LSB;
  localparam [BURST_W-1:0] BURST_MAX = RDR_BURST_MAX[BURST_W-1:0];
  localparam [1:0] RESP_OKAY = 2'b00;

  // Unused FIFO status
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] cmd_level;
  wire [4:0] deliver_level;
  wire buf_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire flush = seq_dma_flush;
  wire r_fire = rvalid && rready;

  // Command queues for the address generator and for delivery
  wire cmd_ready;
  wire cmd_valid;
  wire cmd_pop;
  wire [CMD_W-1:0] cmd_data;
  wire deliver_ready;
  wire deliver_valid;
  wire deliver_pop;
  wire [DELIVER_W-1:0] deliver_data;
  wire accept = seq_rd_valid && dma_rd_ready;

  assign dma_rd_ready = cmd_ready && deliver_ready && !flush;

  wf_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear || flush),
      .wr_valid(accept),
      .wr_ready(cmd_ready),
      .wr_data ({seq_rd_dest, seq_rd_beats, seq_rd_addr}),
      .rd_valid(cmd_valid),
      .rd_ready(cmd_pop),
      .rd_data (cmd_data),
      .level   (cmd_level)
  );

  wf_fifo #(
      .WIDTH(DELIVER_W),
      .DEPTH(16)
  ) u_deliver_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear || flush),
      .wr_valid(accept),
      .wr_ready(deliver_ready),
      .wr_data ({seq_rd_dest, seq_rd_beats - 1'b1}),
      .rd_valid(deliver_valid),
      .rd_ready(deliver_pop),
      .rd_data (deliver_data),
      .level   (deliver_level)
  );

  // Address generator
  reg ag_valid;
  reg [RDR_AXI_ADDR_W-1:0] ag_addr;
  reg [PAGE_W-1:0] ag_page_next;
  reg [RDR_CMD_BEATS_W-1:0] ag_left;
  reg [1:0] ag_dest;

  wire tag_ready;
  wire [3:0] tag_level;
  wire tag_valid;
  wire [1:0] tag_dest;
  wire [BUF_LEVEL_W-1:0] buf_level;

  // Size the burst to the command end, the 4 KiB page end or 16 beats
  wire ag_page_tail = (ag_addr[11:7] == 5'h1f);
  wire [BURST_W-1:0] ag_to_page = ag_page_tail ? (BURST_MAX - {1'b0, ag_addr[6:3]}) : BURST_MAX;
  wire ag_last = (ag_left <= {{(RDR_CMD_BEATS_W - BURST_W) {1'b0}}, ag_to_page});
  wire [BURST_W-1:0] ag_len = ag_last ? ag_left[BURST_W-1:0] : ag_to_page;

  // Issue while a slot is free and the buffer has room for a full burst
  wire [BUF_LEVEL_W:0] ag_reserved = {2'b00, tag_level, 4'b0000} + {1'b0, buf_level};
  wire ag_room = (ag_reserved <= BUF_ISSUE_MAX);
  wire ag_issue = ag_valid && !flush && (!arvalid || arready) && tag_ready && ag_room;

  assign cmd_pop = cmd_valid && !flush && (!ag_valid || (ag_issue && ag_last));

  // Step within the page, and take the next page from a register, because a command of
  // at most 255 beats crosses at most one page boundary
  wire [RDR_AXI_ADDR_W-1:0] cmd_addr = cmd_data[RDR_AXI_ADDR_W-1:0];
  wire [OFFSET_W:0] ag_offset_next = {1'b0, ag_addr[PAGE_LSB-1:BEAT_LSB]} +
      {{(OFFSET_W + 1 - BURST_W) {1'b0}}, ag_len};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ag_valid     <= 1'b0;
      ag_addr      <= {RDR_AXI_ADDR_W{1'b0}};
      ag_page_next <= {PAGE_W{1'b0}};
      ag_left      <= {RDR_CMD_BEATS_W{1'b0}};
      ag_dest      <= 2'd0;
    end else if (seq_clear || flush) begin
      ag_valid <= 1'b0;
    end else if (cmd_pop) begin
      ag_valid     <= 1'b1;
      ag_dest      <= cmd_data[CMD_W-1-:2];
      ag_left      <= cmd_data[RDR_AXI_ADDR_W+:RDR_CMD_BEATS_W];
      ag_addr      <= cmd_addr;
      ag_page_next <= cmd_addr[RDR_AXI_ADDR_W-1:PAGE_LSB] + 1'b1;
    end else if (ag_issue) begin
      ag_valid <= !ag_last;
      ag_left <= ag_left - {{(RDR_CMD_BEATS_W - BURST_W) {1'b0}}, ag_len};
      ag_addr[PAGE_LSB-1:BEAT_LSB] <= ag_offset_next[OFFSET_W-1:0];
      if (ag_offset_next[OFFSET_W]) ag_addr[RDR_AXI_ADDR_W-1:PAGE_LSB] <= ag_page_next;
    end
  end

  // Present the burst until it is accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      araddr  <= {RDR_AXI_ADDR_W{1'b0}};
      arlen   <= 8'd0;
    end else if (ag_issue) begin
      arvalid <= 1'b1;
      araddr  <= ag_addr;
      arlen   <= {3'd0, ag_len - 1'b1};
    end else if (arready) begin
      arvalid <= 1'b0;
    end
  end

  // Keep the destination of every outstanding burst
  wf_fifo #(
      .WIDTH(2),
      .DEPTH(RDR_OUTSTANDING)
  ) u_tag_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear),
      .wr_valid(ag_issue),
      .wr_ready(tag_ready),
      .wr_data (ag_dest),
      .rd_valid(tag_valid),
      .rd_ready(r_fire && rlast),
      .rd_data (tag_dest),
      .level   (tag_level)
  );

  // Accept every beat, and report error responses outside a flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready          <= 1'b0;
      dma_rd_err      <= 1'b0;
      dma_rd_err_dest <= 2'd0;
    end else begin
      rready     <= 1'b1;
      dma_rd_err <= r_fire && (rresp != RESP_OKAY) && !flush;
      if (r_fire) dma_rd_err_dest <= tag_dest;
    end
  end

  // Buffer the beats, dropping them during a flush
  wire buf_valid;
  wire buf_pop;

  wf_sram_fifo #(
      .WIDTH(RDR_AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear || flush),
      .wr_valid(r_fire && !flush),
      .wr_ready(buf_wr_ready),
      .wr_data (rdata),
      .rd_valid(buf_valid),
      .rd_ready(buf_pop),
      .rd_data (dma_rd_data),
      .level   (buf_level)
  );

  // Deliver beats in command order with their destination and last flag
  reg [RDR_CMD_BEATS_W-1:0] deliver_count;

  wire [RDR_CMD_BEATS_W-1:0] deliver_beats_m1 = deliver_data[RDR_CMD_BEATS_W-1:0];
  wire deliver_take = (dma_rd_data_dest == RDR_DEST_DESC) ? seq_rd_data_ready : win_rd_data_ready;

  assign dma_rd_data_valid = buf_valid && deliver_valid && !flush;
  assign dma_rd_data_dest = deliver_data[DELIVER_W-1-:2];
  assign dma_rd_data_last = (deliver_count == deliver_beats_m1);
  assign buf_pop = dma_rd_data_valid && deliver_take;
  assign deliver_pop = buf_pop && dma_rd_data_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_count <= {RDR_CMD_BEATS_W{1'b0}};
    end else if (seq_clear || flush || deliver_pop) begin
      deliver_count <= {RDR_CMD_BEATS_W{1'b0}};
    end else if (buf_pop) begin
      deliver_count <= deliver_count + 1'b1;
    end
  end

  assign dma_rd_idle = !cmd_valid && !ag_valid && !arvalid && !tag_valid && !deliver_valid &&
      (buf_level == {BUF_LEVEL_W{1'b0}});

endmodule
