// DMA engine checker

module wf_dma_chk #(
    parameter int RCMD_BITS = 1,
    parameter int WCMD_BITS = 1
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
    input logic                 awvalid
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
    .WCMD_BITS(WCMD_W)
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
    .wlen_push      (u_wr.aw_fire),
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
    .awvalid        (awvalid)
);
