// Radar DMA write engine

module wf_rdr_dma_wr (
    clk,
    rst_n,
    seq_clear,
    seq_dma_flush,
    pow_wr_valid,
    dma_pow_wr_ready,
    pow_wr_addr,
    pow_wr_beats,
    pow_wdata_valid,
    dma_pow_wdata_ready,
    pow_wdata,
    ang_wr_valid,
    dma_ang_wr_ready,
    ang_wr_addr,
    ang_wdata,
    seq_wr_valid,
    dma_seq_wr_ready,
    seq_wr_addr,
    seq_wdata_valid,
    dma_seq_wdata_ready,
    seq_wdata,
    dma_wr_idle,
    dma_wr_err,
    awaddr,
    awlen,
    awvalid,
    awready,
    wdata,
    wlast,
    wvalid,
    wready,
    bresp,
    bvalid,
    bready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire seq_clear;
  input wire seq_dma_flush;
  input wire pow_wr_valid;
  output wire dma_pow_wr_ready;
  input wire [RDR_AXI_ADDR_W-1:0] pow_wr_addr;
  input wire [RDR_CMD_BEATS_W-1:0] pow_wr_beats;
  input wire pow_wdata_valid;
  output wire dma_pow_wdata_ready;
  input wire [RDR_AXI_DATA_W-1:0] pow_wdata;
  input wire ang_wr_valid;
  output wire dma_ang_wr_ready;
  input wire [RDR_AXI_ADDR_W-1:0] ang_wr_addr;
  input wire [RDR_AXI_DATA_W-1:0] ang_wdata;
  input wire seq_wr_valid;
  output wire dma_seq_wr_ready;
  input wire [RDR_AXI_ADDR_W-1:0] seq_wr_addr;
  input wire seq_wdata_valid;
  output wire dma_seq_wdata_ready;
  input wire [RDR_AXI_DATA_W-1:0] seq_wdata;
  output wire dma_wr_idle;
  output reg dma_wr_err;
  output reg [RDR_AXI_ADDR_W-1:0] awaddr;
  output reg [7:0] awlen;
  output reg awvalid;
  input wire awready;
  output wire [RDR_AXI_DATA_W-1:0] wdata;
  output wire wlast;
  output wire wvalid;
  input wire wready;
  input wire [1:0] bresp;
  input wire bvalid;
  output reg bready;

  localparam integer BUF_DEPTH = 64;
  localparam integer BUF_LEVEL_W = 7;
  localparam integer LEN_W = 4;
  localparam integer PAGE_LSB = 12;
  localparam integer PAGE_W = RDR_AXI_ADDR_W - PAGE_LSB;
  localparam integer BEAT_LSB = 3;
  localparam integer OFFSET_W = PAGE_LSB - BEAT_LSB;
  localparam integer AW_W = RDR_AXI_ADDR_W + LEN_W;
  localparam integer OUT_W = 4;
  localparam [OUT_W-1:0] OUT_MAX = RDR_OUTSTANDING[OUT_W-1:0];
  localparam [RDR_CMD_BEATS_W-1:0] STAT_BEATS = RDR_STAT_BEATS[RDR_CMD_BEATS_W-1:0];
  localparam [RDR_CMD_BEATS_W-1:0] ONE_BEAT = 1;
  localparam [1:0] RESP_OKAY = 2'b00;

  localparam [1:0] SRC_POW = 2'd0;
  localparam [1:0] SRC_ANG = 2'd1;
  localparam [1:0] SRC_SEQ = 2'd2;

  // Unused FIFO status
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] aw_level;
  wire [3:0] wlen_level;
  wire wlen_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire flush = seq_dma_flush;

  // Take one command at a time into the next slot, in priority order
  reg next_valid;
  reg [1:0] next_src;
  reg [RDR_AXI_ADDR_W-1:0] next_addr;
  reg [RDR_CMD_BEATS_W-1:0] next_beats;
  reg [RDR_AXI_DATA_W-1:0] next_data;

  wire next_free = !next_valid && !flush;

  assign dma_pow_wr_ready = next_free;
  assign dma_ang_wr_ready = next_free && !pow_wr_valid;
  assign dma_seq_wr_ready = next_free && !pow_wr_valid && !ang_wr_valid;

  wire pow_accept = pow_wr_valid && dma_pow_wr_ready;
  wire ang_accept = ang_wr_valid && dma_ang_wr_ready;
  wire seq_accept = seq_wr_valid && dma_seq_wr_ready;

  // Fill stage state
  reg fill_valid;
  reg [1:0] fill_src;
  reg [RDR_AXI_ADDR_W-1:0] fill_addr;
  reg [RDR_AXI_ADDR_W-1:0] fill_burst_addr;
  reg [RDR_CMD_BEATS_W-1:0] fill_left;
  reg [LEN_W-1:0] fill_count;
  reg [RDR_AXI_DATA_W-1:0] fill_data;
  reg [PAGE_W-1:0] fill_page_next;

  wire fill_space;
  wire fill_done;
  wire fill_load = next_valid && !flush && (!fill_valid || fill_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_src   <= SRC_POW;
      next_addr  <= {RDR_AXI_ADDR_W{1'b0}};
      next_beats <= {RDR_CMD_BEATS_W{1'b0}};
      next_data  <= {RDR_AXI_DATA_W{1'b0}};
    end else if (seq_clear || flush) begin
      next_valid <= 1'b0;
    end else if (pow_accept) begin
      next_valid <= 1'b1;
      next_src   <= SRC_POW;
      next_addr  <= pow_wr_addr;
      next_beats <= pow_wr_beats;
    end else if (ang_accept) begin
      next_valid <= 1'b1;
      next_src   <= SRC_ANG;
      next_addr  <= ang_wr_addr;
      next_beats <= ONE_BEAT;
      next_data  <= ang_wdata;
    end else if (seq_accept) begin
      next_valid <= 1'b1;
      next_src   <= SRC_SEQ;
      next_addr  <= seq_wr_addr;
      next_beats <= STAT_BEATS;
    end else if (fill_load) begin
      next_valid <= 1'b0;
    end
  end

  // Pick the beat source of the command being filled
  reg src_valid;
  reg [RDR_AXI_DATA_W-1:0] src_data;

  always @(*) begin
    case (fill_src)
      SRC_POW: begin
        src_valid = pow_wdata_valid;
        src_data  = pow_wdata;
      end
      SRC_SEQ: begin
        src_valid = seq_wdata_valid;
        src_data  = seq_wdata;
      end
      default: begin
        src_valid = 1'b1;
        src_data  = fill_data;
      end
    endcase
  end

  wire fill_take = fill_valid && !flush && fill_space;
  wire fill_beat = fill_take && src_valid;

  assign dma_pow_wdata_ready = fill_take && (fill_src == SRC_POW);
  assign dma_seq_wdata_ready = fill_take && (fill_src == SRC_SEQ);

  // Close a burst at the command end, at 16 beats or before a 4 KiB boundary. A command
  // of at most 255 beats crosses at most one boundary, so the next page is taken from a
  // register loaded with the command.
  wire fill_last = (fill_left == ONE_BEAT);
  wire [OFFSET_W:0] fill_offset_next = {1'b0, fill_addr[PAGE_LSB-1:BEAT_LSB]} + 1'b1;
  wire fill_burst_end = fill_last || (fill_count == {LEN_W{1'b1}}) || fill_offset_next[OFFSET_W];
  wire [RDR_AXI_ADDR_W-1:0] fill_addr_next = {
    fill_offset_next[OFFSET_W] ? fill_page_next : fill_addr[RDR_AXI_ADDR_W-1:PAGE_LSB],
    fill_offset_next[OFFSET_W-1:0],
    fill_addr[BEAT_LSB-1:0]
  };

  assign fill_done = fill_beat && fill_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid      <= 1'b0;
      fill_src        <= SRC_POW;
      fill_addr       <= {RDR_AXI_ADDR_W{1'b0}};
      fill_burst_addr <= {RDR_AXI_ADDR_W{1'b0}};
      fill_left       <= {RDR_CMD_BEATS_W{1'b0}};
      fill_count      <= {LEN_W{1'b0}};
      fill_data       <= {RDR_AXI_DATA_W{1'b0}};
      fill_page_next  <= {PAGE_W{1'b0}};
    end else if (seq_clear || flush) begin
      fill_valid <= 1'b0;
    end else if (fill_load) begin
      fill_valid      <= 1'b1;
      fill_src        <= next_src;
      fill_addr       <= next_addr;
      fill_page_next  <= next_addr[RDR_AXI_ADDR_W-1:PAGE_LSB] + 1'b1;
      fill_burst_addr <= next_addr;
      fill_left       <= next_beats;
      fill_count      <= {LEN_W{1'b0}};
      fill_data       <= next_data;
    end else if (fill_beat) begin
      fill_valid <= !fill_last;
      fill_addr  <= fill_addr_next;
      fill_left  <= fill_left - 1'b1;
      if (fill_burst_end) begin
        fill_count      <= {LEN_W{1'b0}};
        fill_burst_addr <= fill_addr_next;
      end else begin
        fill_count <= fill_count + 1'b1;
      end
    end
  end

  // Hold burst data, then queue the burst address once its last beat is in
  wire buf_valid;
  wire buf_pop;
  wire buf_ready;
  wire [BUF_LEVEL_W-1:0] buf_level;
  wire aw_ready;
  wire aw_valid;
  wire aw_pop;
  wire [AW_W-1:0] aw_data;
  wire w_drained;

  assign fill_space = buf_ready && aw_ready;

  wf_sram_fifo #(
      .WIDTH(RDR_AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear || (flush && w_drained)),
      .wr_valid(fill_beat),
      .wr_ready(buf_ready),
      .wr_data (src_data),
      .rd_valid(buf_valid),
      .rd_ready(buf_pop),
      .rd_data (wdata),
      .level   (buf_level)
  );

  wf_fifo #(
      .WIDTH(AW_W),
      .DEPTH(RDR_OUTSTANDING)
  ) u_aw_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear || flush),
      .wr_valid(fill_beat && fill_burst_end),
      .wr_ready(aw_ready),
      .wr_data ({fill_count, fill_burst_addr}),
      .rd_valid(aw_valid),
      .rd_ready(aw_pop),
      .rd_data (aw_data),
      .level   (aw_level)
  );

  // Issue addresses with at most 8 bursts awaiting their response
  reg [OUT_W-1:0] wr_outstanding;

  wire aw_fire = awvalid && awready;
  wire b_fire = bvalid && bready;

  assign aw_pop = aw_valid && !flush && (!awvalid || awready) && (wr_outstanding != OUT_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      awaddr  <= {RDR_AXI_ADDR_W{1'b0}};
      awlen   <= 8'd0;
    end else if (aw_pop) begin
      awvalid <= 1'b1;
      awaddr  <= aw_data[RDR_AXI_ADDR_W-1:0];
      awlen   <= {4'd0, aw_data[AW_W-1-:LEN_W]};
    end else if (awready) begin
      awvalid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outstanding <= {OUT_W{1'b0}};
    end else if (aw_pop && !b_fire) begin
      wr_outstanding <= wr_outstanding + 1'b1;
    end else if (!aw_pop && b_fire) begin
      wr_outstanding <= wr_outstanding - 1'b1;
    end
  end

  // Send the beats of addressed bursts in order
  wire wlen_valid;
  wire [LEN_W-1:0] wlen_m1;
  reg [LEN_W-1:0] w_beat;

  wf_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(RDR_OUTSTANDING)
  ) u_wlen_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (seq_clear),
      .wr_valid(aw_fire),
      .wr_ready(wlen_ready),
      .wr_data (awlen[LEN_W-1:0]),
      .rd_valid(wlen_valid),
      .rd_ready(wvalid && wready && wlast),
      .rd_data (wlen_m1),
      .level   (wlen_level)
  );

  assign wvalid = buf_valid && wlen_valid;
  assign wlast = (w_beat == wlen_m1);
  assign buf_pop = wvalid && wready;
  assign w_drained = !awvalid && !wlen_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= {LEN_W{1'b0}};
    end else if (seq_clear || (buf_pop && wlast)) begin
      w_beat <= {LEN_W{1'b0}};
    end else if (buf_pop) begin
      w_beat <= w_beat + 1'b1;
    end
  end

  // Take every response, and report error responses outside a flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready     <= 1'b0;
      dma_wr_err <= 1'b0;
    end else begin
      bready     <= 1'b1;
      dma_wr_err <= b_fire && (bresp != RESP_OKAY) && !flush;
    end
  end

  assign dma_wr_idle = !next_valid && !fill_valid && !aw_valid && !awvalid && !wlen_valid &&
      (wr_outstanding == {OUT_W{1'b0}}) && (buf_level == {BUF_LEVEL_W{1'b0}});

endmodule
