// DMA write bookkeeping checker

module wf_dma_wr_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_flush,
    input logic       cmd_clear,
    input logic       cmd_wr_valid,
    input logic       dma_wr_ready,
    input logic       cmd_st_valid,
    input logic       dma_st_ready,
    input logic       awvalid,
    input logic       awready,
    input logic [7:0] awlen,
    input logic [5:0] aw_info,
    input logic       wvalid,
    input logic       wready,
    input logic       wlast,
    input logic       bvalid,
    input logic       bready,
    input logic       bq_valid,
    input logic [3:0] wr_outst,
    input logic       dma_wr_done,
    input logic [7:0] dma_stores_done,
    input logic       seq_empty_done,
    input logic       dma_wr_idle,
    input logic       wq_valid,
    input logic       pend_valid,
    input logic       wbuf_valid,
    input logic [2:0] seq_state,
    input logic       aw_raise,
    input logic       aw_drop,
    input logic [4:0] pend_len,
    input logic       wbuf_pop,
    input logic       w_send,
    input logic [6:0] wbuf_level,
    input logic [6:0] wr_avail,
    input logic       wr_stop_valid
);

  localparam int OUTSTANDING = 8;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;

  // Mirror the addressed bursts: length, last burst of its command, tile store
  typedef struct packed {
    logic [3:0] len;
    logic       last;
    logic       tile;
  } chk_burst_t;

  chk_burst_t chk_unwritten[$];
  chk_burst_t chk_unanswered[$];
  int         chk_beat;
  int         chk_cmds;
  int         chk_dones;
  logic [7:0] chk_tiles_done;
  logic       chk_flushed;
  logic       chk_stopped;

  wire chk_tile_answered = b_fire && chk_unanswered.size() != 0 && chk_unanswered[0].last &&
                           chk_unanswered[0].tile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || cmd_clear) begin
      chk_unwritten.delete();
      chk_unanswered.delete();
      chk_beat       <= 0;
      chk_cmds       <= 0;
      chk_dones      <= 0;
      chk_tiles_done <= 8'd0;
      chk_flushed    <= 1'b0;
      chk_stopped    <= 1'b0;
    end else begin
      if (w_fire) begin
        chk_beat <= wlast ? 0 : chk_beat + 1;
        if (wlast && chk_unwritten.size() != 0) void'(chk_unwritten.pop_front());
      end
      chk_tiles_done <= chk_tiles_done + 8'(chk_tile_answered) + 8'(seq_empty_done);
      if (b_fire && chk_unanswered.size() != 0) void'(chk_unanswered.pop_front());
      if (aw_fire) begin
        chk_unwritten.push_back('{len: awlen[3:0], last: aw_info[5], tile: aw_info[0]});
        chk_unanswered.push_back('{len: awlen[3:0], last: aw_info[5], tile: aw_info[0]});
      end
      chk_cmds  <= chk_cmds + int'(cmd_wr_valid && dma_wr_ready) + int'(cmd_st_valid && dma_st_ready);
      chk_dones <= chk_dones + int'(dma_wr_done);
      if (cmd_flush) chk_flushed <= 1'b1;
      if (wr_stop_valid) chk_stopped <= 1'b1;
    end
  end

  wire chk_quiet = dma_wr_idle && !cmd_wr_valid && !cmd_st_valid && !wq_valid && !pend_valid && !wbuf_valid &&
                   !seq_empty_done && (seq_state == 3'd0) && !chk_flushed;
  wire [7:0] chk_store_gap = chk_tiles_done - dma_stores_done;

  // Write bursts outstanding never pass 8
  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   chk_unanswered.size() <= OUTSTANDING && wr_outst <= OUTSTANDING)
  else $error("more than %0d write bursts outstanding", OUTSTANDING);

  // Every beat belongs to an addressed burst and the last one carries wlast
  a_wr_beat :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   w_fire |-> chk_unwritten.size() != 0 &&
                       wlast == (chk_beat == int'(chk_unwritten[0].len)))
  else $error("write beat %0d outside its burst or with the wrong wlast", chk_beat);

  // Every response is matched to a waiting burst
  a_wr_response :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   b_fire |-> bq_valid && chk_unanswered.size() != 0)
  else $error("write response without a burst waiting for it");

  // Each command completes exactly once
  a_wr_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear || chk_flushed)
                   chk_dones <= chk_cmds)
  else $error("%0d write completions for %0d commands", chk_dones, chk_cmds);

  // Dropped commands report nothing, so the count is exact only before a stop
  a_wr_done_all :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear || chk_stopped)
                   chk_quiet |-> chk_dones + int'(dma_wr_done) == chk_cmds)
  else $error("write engine quiet with %0d of %0d commands complete", chk_dones, chk_cmds);

  // A tile store is counted only after the response of its last burst
  a_wr_store_count :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) !chk_store_gap[7])
  else $error("store count %0d ahead of %0d completed tile stores", dma_stores_done, chk_tiles_done);

  // Follow every buffered word to the burst that takes it, addressed or dropped
  typedef struct packed {
    logic [4:0] len;
    logic       drop;
  } chk_claim_t;

  chk_claim_t chk_claims     [$];
  int         chk_claim_word;
  int         chk_claimed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || cmd_clear) begin
      chk_claims.delete();
      chk_claim_word <= 0;
      chk_claimed    <= 0;
    end else begin
      automatic int word = chk_claim_word;
      if (wbuf_pop && chk_claims.size() != 0) begin
        word++;
        if (word == int'(chk_claims[0].len)) begin
          void'(chk_claims.pop_front());
          word = 0;
        end
      end
      chk_claim_word <= word;
      if (aw_raise || aw_drop) chk_claims.push_back('{len: pend_len, drop: aw_drop});
      chk_claimed <= chk_claimed + ((aw_raise || aw_drop) ? int'(pend_len) : 0) - int'(wbuf_pop);
    end
  end

  // A burst is either addressed or dropped, never both
  a_wr_claim_once :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) !(aw_raise && aw_drop))
  else $error("write burst both raised and dropped");

  // Words leave the buffer only for a claimed burst, and a dropped burst's words never reach W
  a_wr_word_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   wbuf_pop |-> chk_claims.size() != 0 && (w_send == !chk_claims[0].drop))
  else
    $error(
        "write buffer word %0d popped outside its burst or sent from a dropped burst",
        chk_claim_word
    );

  // Buffered words are the unclaimed ones plus the rest of every claimed burst
  a_wr_buffer_words :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   int'(wbuf_level) == int'(wr_avail) + chk_claimed)
  else
    $error(
        "write buffer holds %0d words, %0d unclaimed and %0d claimed",
        wbuf_level,
        wr_avail,
        chk_claimed
    );

  // Dropped bursts are never outstanding
  a_wr_drop_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   int'(wr_outst) == chk_unanswered.size() + int'(awvalid))
  else
    $error(
        "%0d write bursts counted outstanding, %0d addressed",
        wr_outst,
        chk_unanswered.size() + int'(awvalid)
    );

endmodule

bind wf_dma_wr wf_dma_wr_chk u_wf_dma_wr_chk (
    .seq_state(u_seq.sq_state),
    .*
);
