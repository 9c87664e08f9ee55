// DMA engine checker

module wf_dma_chk #(
    parameter int RCMD_BITS = 1,
    parameter int WCMD_BITS = 1,
    parameter int TAG_BITS  = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cmd_flush,
    input logic                 cmd_clear,
    input logic                 dma_idle,
    input logic                 cmd_rd_valid,
    input logic                 dma_rd_ready,
    input logic [RCMD_BITS-1:0] cmd_rd_cmd,
    input logic                 cmd_wr_valid,
    input logic                 dma_wr_ready,
    input logic [WCMD_BITS-1:0] cmd_wr_cmd,
    input logic                 rq_valid,
    input logic                 rq_pop,
    input logic                 wq_valid,
    input logic                 wq_pop,
    input logic                 route_tag_push,
    input logic                 route_tag_ready,
    input logic                 route_tag_pop,
    input logic                 route_tag_valid,
    input logic                 rtag_push,
    input logic                 rtag_ready,
    input logic                 rtag_pop,
    input logic                 rtag_valid,
    input logic                 route_cmd_pop,
    input logic                 route_cmd_valid,
    input logic                 wlen_push,
    input logic                 wlen_pop,
    input logic                 wlen_valid,
    input logic [          3:0] wlen_level,
    input logic                 bq_pop,
    input logic                 bq_valid,
    input logic [          3:0] bq_level,
    input logic                 pend_push,
    input logic                 pend_ready,
    input logic [         41:0] pend_burst,
    input logic                 st_take,
    input logic                 st_busy,
    input logic [          3:0] st_store_beat,
    input logic                 st_reads_done,
    input logic [          6:0] rd_reserved,
    input logic [          6:0] rbuf_level,
    input logic                 rbuf_push,
    input logic                 rbuf_pop,
    input logic                 rbuf_valid,
    input logic [          6:0] wr_reserved,
    input logic [          6:0] wbuf_level,
    input logic                 wbuf_push,
    input logic                 wbuf_pop,
    input logic                 wbuf_valid,
    input logic                 act_wr_valid,
    input logic                 act_wr_ready,
    input logic [          2:0] act_wr_bank,
    input logic [          9:0] act_wr_addr,
    input logic [         63:0] act_wr_data,
    input logic                 wgt_wr_valid,
    input logic                 wgt_wr_ready,
    input logic [          1:0] wgt_wr_bank,
    input logic [          9:0] wgt_wr_addr,
    input logic [         63:0] wgt_wr_data,
    input logic                 act_rd_valid,
    input logic                 act_rd_ready,
    input logic [          2:0] act_rd_bank,
    input logic [          9:0] act_rd_addr,
    input logic                 out_held,
    input logic                 arvalid,
    input logic                 arready,
    input logic                 awvalid,
    input logic                 awready,
    input logic                 rvalid,
    input logic                 rready,
    input logic                 rlast,
    input logic [          1:0] rresp,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          1:0] bresp,
    input logic                 ar_raise,
    input logic [ TAG_BITS-1:0] ar_tag,
    input logic [ TAG_BITS-1:0] aw_tag,
    input logic                 rd_stop_valid,
    input logic [ TAG_BITS-1:0] rd_stop_tag,
    input logic                 wr_stop_valid,
    input logic [ TAG_BITS-1:0] wr_stop_tag
);

  localparam int BUF_WORDS = 64;
  localparam int ENGINE_FIFO_DEPTH = 8;

  // Command handshakes into the engine FIFOs
  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   cmd_rd_valid && !dma_rd_ready |=> cmd_rd_valid && $stable(
      cmd_rd_cmd
  ))
  else $error("wf_dma_chk: read command dropped or changed before ready");

  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   cmd_wr_valid && !dma_wr_ready |=> cmd_wr_valid && $stable(
      cmd_wr_cmd
  ))
  else $error("wf_dma_chk: write command dropped or changed before ready");

  a_rq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rq_pop |-> rq_valid && !cmd_flush)
  else $error("wf_dma_chk: read command popped while empty or flushing");

  a_wq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) wq_pop |-> wq_valid && !cmd_flush)
  else $error("wf_dma_chk: write command popped while empty or flushing");

  // Tag FIFOs never overflow or underflow
  a_route_tag_over :
  assert property (@(posedge clk) disable iff (!rst_n) route_tag_push |-> route_tag_ready)
  else $error("wf_dma_chk: route tag FIFO overflow");

  a_route_tag_under :
  assert property (@(posedge clk) disable iff (!rst_n) route_tag_pop |-> route_tag_valid)
  else $error("wf_dma_chk: route tag FIFO underflow");

  a_rtag_over :
  assert property (@(posedge clk) disable iff (!rst_n) rtag_push |-> rtag_ready)
  else $error("wf_dma_chk: response tag FIFO overflow");

  a_rtag_under :
  assert property (@(posedge clk) disable iff (!rst_n) rtag_pop |-> rtag_valid)
  else $error("wf_dma_chk: RLAST with no burst tag");

  a_route_cmd_under :
  assert property (@(posedge clk) disable iff (!rst_n) route_cmd_pop |-> route_cmd_valid)
  else $error("wf_dma_chk: route command FIFO underflow");

  a_wlen_over :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wlen_push |-> (int'(wlen_level) < ENGINE_FIFO_DEPTH) || wlen_pop)
  else $error("wf_dma_chk: write length FIFO overflow");

  a_wlen_under :
  assert property (@(posedge clk) disable iff (!rst_n) wlen_pop |-> wlen_valid)
  else $error("wf_dma_chk: write length FIFO underflow");

  a_bq_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(bq_level) <= ENGINE_FIFO_DEPTH)
  else $error("wf_dma_chk: response FIFO level %0d", bq_level);

  a_bq_under :
  assert property (@(posedge clk) disable iff (!rst_n) bq_pop |-> bq_valid)
  else $error("wf_dma_chk: B with no burst tag");

  a_pend_over :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> pend_ready)
  else $error("wf_dma_chk: pending burst FIFO overflow");

  // Buffers stay within their reservations
  a_rd_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (int'(rd_reserved) <= BUF_WORDS) && (int'(rbuf_level) <= rd_reserved))
  else $error("wf_dma_chk: read buffer %0d over reservation %0d", rbuf_level, rd_reserved);

  a_rbuf_push :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_push |-> (int'(rbuf_level) < BUF_WORDS))
  else $error("wf_dma_chk: read buffer overflow");

  a_rbuf_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_pop |-> rbuf_valid)
  else $error("wf_dma_chk: read buffer underflow");

  a_wr_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (int'(wr_reserved) <= BUF_WORDS) && (int'(wbuf_level) <= wr_reserved))
  else $error("wf_dma_chk: write buffer %0d over reservation %0d", wbuf_level, wr_reserved);

  a_wbuf_push :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_push |-> (int'(wbuf_level) < BUF_WORDS))
  else $error("wf_dma_chk: write buffer overflow");

  a_wbuf_pop :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_pop |-> wbuf_valid)
  else $error("wf_dma_chk: write buffer underflow");

  // Scratchpad requests hold until accepted
  a_act_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   act_wr_valid && !act_wr_ready |=>
                   act_wr_valid && $stable(
      {act_wr_bank, act_wr_addr, act_wr_data}
  ))
  else $error("wf_dma_chk: activation write changed before ready");

  a_wgt_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   wgt_wr_valid && !wgt_wr_ready |=>
                   wgt_wr_valid && $stable(
      {wgt_wr_bank, wgt_wr_addr, wgt_wr_data}
  ))
  else $error("wf_dma_chk: weight write changed before ready");

  a_act_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   act_rd_valid && !act_rd_ready |=> act_rd_valid && $stable(
      {act_rd_bank, act_rd_addr}
  ))
  else $error("wf_dma_chk: activation read changed before ready");

  // A flush lets out at most the one write already presented
  int flush_writes;
  bit flush_first;
  bit flush_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !cmd_flush) begin
      flush_writes = 0;
      flush_first  = 1'b1;
      flush_held   = 1'b0;
    end else begin
      if (flush_first) flush_held = out_held;
      flush_first = 1'b0;
      flush_writes += int'(act_wr_valid && act_wr_ready) + int'(wgt_wr_valid && wgt_wr_ready);
      if (flush_writes > int'(flush_held))
        $error("wf_dma_chk: scratchpad write of discarded data during a flush");
    end
  end

  // Status records enter the burst queue whole, between store bursts
  a_status_burst :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      pend_push && !pend_burst[0] |-> pend_burst[6+:4] == 4'd3 && pend_burst[5] && st_busy)
  else $error("wf_dma_chk: status burst pushed with %0d beats", pend_burst[6+:4] + 1);

  a_status_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      st_take |-> st_store_beat == 4'd0 && st_reads_done && !st_busy)
  else $error("wf_dma_chk: status record taken inside a store burst");

  a_flush_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(arvalid) |-> !$past(cmd_flush))
  else $error("wf_dma_chk: new read address during a flush");

  a_flush_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(awvalid) |-> !$past(cmd_flush))
  else $error("wf_dma_chk: new write address during a flush");

  // Follow the tag of every burst on the bus and keep the earliest error tag
  logic [TAG_BITS-1:0] chk_rd_tags    [$];
  logic [TAG_BITS-1:0] chk_wr_tags    [$];
  logic                chk_stop_valid;
  logic [TAG_BITS-1:0] chk_stop_tag;

  function automatic bit tag_before(logic [TAG_BITS-1:0] a, logic [TAG_BITS-1:0] b);
    logic [TAG_BITS-1:0] gap = a - b;
    return gap[TAG_BITS-1];
  endfunction

  function automatic bit tag_stopped(logic [TAG_BITS-1:0] tag);
    return chk_stop_valid && !tag_before(tag, chk_stop_tag);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || cmd_clear) begin
      chk_rd_tags.delete();
      chk_wr_tags.delete();
      chk_stop_valid <= 1'b0;
      chk_stop_tag   <= '0;
    end else begin
      automatic logic                valid = chk_stop_valid;
      automatic logic [TAG_BITS-1:0] tag = chk_stop_tag;
      if (rvalid && rready && rresp != 2'b00 && chk_rd_tags.size() != 0)
        if (!valid || tag_before(chk_rd_tags[0], tag)) begin
          valid = 1'b1;
          tag   = chk_rd_tags[0];
        end
      if (bvalid && bready && bresp != 2'b00 && chk_wr_tags.size() != 0)
        if (!valid || tag_before(chk_wr_tags[0], tag)) begin
          valid = 1'b1;
          tag   = chk_wr_tags[0];
        end
      chk_stop_valid <= valid;
      chk_stop_tag   <= tag;
      if (rvalid && rready && rlast && chk_rd_tags.size() != 0) void'(chk_rd_tags.pop_front());
      if (bvalid && bready && chk_wr_tags.size() != 0) void'(chk_wr_tags.pop_front());
      if (ar_raise) chk_rd_tags.push_back(ar_tag);
      if (awvalid && awready) chk_wr_tags.push_back(aw_tag);
    end
  end

  // No address of the failing layer or a later one is raised after an error response
  logic chk_ar_seen;
  logic chk_aw_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ar_seen <= 1'b0;
      chk_aw_seen <= 1'b0;
    end else begin
      chk_ar_seen <= arvalid;
      chk_aw_seen <= awvalid;
    end
  end

  wire ar_new = arvalid && !chk_ar_seen;
  wire aw_new = awvalid && !chk_aw_seen;
  wire ar_stopped = tag_stopped(ar_tag);
  wire aw_stopped = tag_stopped(aw_tag);

  a_stop_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) ar_new |-> !ar_stopped)
  else
    $error(
        "wf_dma_chk: read burst of tag %0d raised after an error of tag %0d", ar_tag, chk_stop_tag
    );

  a_stop_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) aw_new |-> !aw_stopped)
  else
    $error(
        "wf_dma_chk: write burst of tag %0d raised after an error of tag %0d", aw_tag, chk_stop_tag
    );

  // Both engines hold the same stop state as the bus
  a_stop_state :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   rd_stop_valid == chk_stop_valid && wr_stop_valid == chk_stop_valid &&
                       (!chk_stop_valid || (rd_stop_tag == chk_stop_tag &&
                                            wr_stop_tag == chk_stop_tag)))
  else
    $error(
        "wf_dma_chk: stop state %0d/%0d and %0d/%0d, bus %0d/%0d",
        rd_stop_valid,
        rd_stop_tag,
        wr_stop_valid,
        wr_stop_tag,
        chk_stop_valid,
        chk_stop_tag
    );

  // Clear only while idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_clear |-> dma_idle)
  else $error("wf_dma_chk: cmd_clear while the DMA is busy");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_idle |-> !arvalid && !awvalid && !act_wr_valid && !wgt_wr_valid &&
                                !act_rd_valid)
  else $error("wf_dma_chk: idle with a request pending");

endmodule

bind wf_dma wf_dma_chk #(
    .RCMD_BITS(RCMD_W),
    .WCMD_BITS(WCMD_W),
    .TAG_BITS (NPU_TAG_W)
) u_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_flush      (cmd_flush),
    .cmd_clear      (cmd_clear),
    .dma_idle       (dma_idle),
    .cmd_rd_valid   (cmd_rd_valid),
    .dma_rd_ready   (dma_rd_ready),
    .cmd_rd_cmd     (cmd_rd_cmd),
    .cmd_wr_valid   (cmd_wr_valid),
    .dma_wr_ready   (dma_wr_ready),
    .cmd_wr_cmd     (cmd_wr_cmd),
    .rq_valid       (u_rd.rq_valid),
    .rq_pop         (u_rd.rq_pop),
    .wq_valid       (u_wr.wq_valid),
    .wq_pop         (u_wr.wq_pop),
    .route_tag_push (u_rd.ag_raise),
    .route_tag_ready(u_rd.route_tag_ready),
    .route_tag_pop  (u_rd.route_tag_pop),
    .route_tag_valid(u_rd.route_tag_valid),
    .rtag_push      (u_rd.ag_raise),
    .rtag_ready     (u_rd.rtag_ready),
    .rtag_pop       (u_rd.r_burst_end),
    .rtag_valid     (u_rd.rtag_valid),
    .route_cmd_pop  (u_rd.route_cmd_pop),
    .route_cmd_valid(u_rd.route_cmd_valid),
    .wlen_push      (u_wr.wlen_push),
    .wlen_pop       (u_wr.wlen_pop),
    .wlen_valid     (u_wr.wlen_valid),
    .wlen_level     (u_wr.wlen_level),
    .bq_pop         (u_wr.bq_pop),
    .bq_valid       (u_wr.bq_valid),
    .bq_level       (u_wr.bq_level),
    .pend_push      (u_wr.seq_burst_valid),
    .pend_ready     (u_wr.seq_burst_ready),
    .pend_burst     (u_wr.seq_burst),
    .st_take        (u_wr.u_seq.st_take),
    .st_busy        (u_wr.u_seq.st_busy),
    .st_store_beat  (u_wr.u_seq.sq_beat),
    .st_reads_done  (u_wr.u_seq.sq_reads_done),
    .rd_reserved    (u_rd.ag_reserved),
    .rbuf_level     (u_rd.rbuf_level),
    .rbuf_push      (u_rd.r_fire),
    .rbuf_pop       (u_rd.rbuf_pop),
    .rbuf_valid     (u_rd.rbuf_valid),
    .wr_reserved    (u_wr.wr_reserved),
    .wbuf_level     (u_wr.wbuf_level),
    .wbuf_push      (u_wr.seq_push),
    .wbuf_pop       (u_wr.wbuf_pop),
    .wbuf_valid     (u_wr.wbuf_valid),
    .act_wr_valid   (dma_act_wr_valid),
    .act_wr_ready   (spad_dma_act_wr_ready),
    .act_wr_bank    (dma_act_wr_bank),
    .act_wr_addr    (dma_act_wr_addr),
    .act_wr_data    (dma_act_wr_data),
    .wgt_wr_valid   (dma_wgt_wr_valid),
    .wgt_wr_ready   (spad_dma_wgt_wr_ready),
    .wgt_wr_bank    (dma_wgt_wr_bank),
    .wgt_wr_addr    (dma_wgt_wr_addr),
    .wgt_wr_data    (dma_wgt_wr_data),
    .act_rd_valid   (dma_act_rd_valid),
    .act_rd_ready   (spad_dma_rd_ready),
    .act_rd_bank    (dma_act_rd_bank),
    .act_rd_addr    (dma_act_rd_addr),
    .out_held       (u_rd.u_route.out_valid),
    .arvalid        (arvalid),
    .arready        (arready),
    .awvalid        (awvalid),
    .awready        (awready),
    .rvalid         (rvalid),
    .rready         (rready),
    .rlast          (rlast),
    .rresp          (rresp),
    .bvalid         (bvalid),
    .bready         (bready),
    .bresp          (bresp),
    .ar_raise       (u_rd.ag_raise),
    .ar_tag         (u_rd.ag_tag),
    .aw_tag         (u_wr.aw_info[WCMD_TAG_W:1]),
    .rd_stop_valid  (u_rd.rd_stop_valid),
    .rd_stop_tag    (u_rd.rd_stop_tag),
    .wr_stop_valid  (u_wr.wr_stop_valid),
    .wr_stop_tag    (u_wr.wr_stop_tag)
);
