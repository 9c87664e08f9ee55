// Command processor

module wf_cmd (
    clk,
    rst_n,
    regs_enable,
    regs_abort,
    regs_push_valid,
    regs_push_addr,
    regs_push_count,
    regs_status_pending,
    cmd_push_err,
    cmd_ev_job_done,
    cmd_ev_error,
    cmd_ev_abort_done,
    cmd_err_code,
    cmd_err_layer,
    cmd_err_job,
    cmd_busy,
    cmd_draining,
    cmd_qlevel,
    cmd_rd_valid,
    cmd_rd_cmd,
    dma_rd_ready,
    cmd_wr_valid,
    cmd_wr_cmd,
    dma_wr_ready,
    cmd_st_valid,
    cmd_st_cmd,
    dma_st_ready,
    cmd_cmp_valid,
    cmd_cmp_cmd,
    opf_cmp_ready,
    dma_desc_valid,
    dma_desc_data,
    dma_rd_err,
    dma_rd_err_tag,
    dma_wr_done,
    dma_wr_done_err,
    dma_wr_done_tag,
    dma_wr_done_status,
    dma_idle,
    post_idle,
    tok_act_use,
    tok_act_full,
    tok_wgt_full,
    tok_act_rows,
    tok_out_rows,
    dma_act_fill,
    dma_act_row,
    dma_act_release,
    dma_wgt_fill,
    post_act_fill,
    post_act_rows,
    opf_act_release,
    opf_wgt_release,
    post_layer_done,
    post_layer_done_tag,
    tenc_stat_step,
    tenc_stat_start,
    tenc_stat_pairs,
    tenc_stat_tag,
    tenc_stat_wait_drain,
    opf_stat_wait_dma,
    opf_stat_tag,
    post_stat_wait_slot,
    cmd_flush_dma,
    cmd_flush_opf,
    cmd_flush_post,
    cmd_clear_dma,
    cmd_clear_opf,
    cmd_clear_tenc,
    cmd_clear_lane,
    cmd_clear_pe,
    cmd_clear_post,
    cmd_act_slot_use,
    cmd_wgt_use
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DESC_W = DESC_CFG_BEATS * AXI_DATA_W;
  localparam integer TAGS = 1 << NPU_TAG_W;
  localparam integer NUM_W = RCMD_FENCE_W;

  localparam [2:0] C_RUN = 3'd0;
  localparam [2:0] C_DRAIN = 3'd1;
  localparam [2:0] C_FLUSH = 3'd2;
  localparam [2:0] C_CLEAR = 3'd3;
  localparam [2:0] C_REPORT = 3'd4;

  // Engines see flush for this many cycles before idle is trusted
  localparam [1:0] FLUSH_SETTLE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire regs_abort;
  input wire regs_push_valid;
  input wire [31:0] regs_push_addr;
  input wire [7:0] regs_push_count;
  input wire regs_status_pending;
  output wire cmd_push_err;
  output wire cmd_ev_job_done;
  output wire cmd_ev_error;
  output wire cmd_ev_abort_done;
  output wire [7:0] cmd_err_code;
  output wire [7:0] cmd_err_layer;
  output wire [7:0] cmd_err_job;
  output wire cmd_busy;
  output wire cmd_draining;
  output wire [2:0] cmd_qlevel;
  output wire cmd_rd_valid;
  output wire [RCMD_W-1:0] cmd_rd_cmd;
  input wire dma_rd_ready;
  output wire cmd_wr_valid;
  output wire [WCMD_W-1:0] cmd_wr_cmd;
  input wire dma_wr_ready;
  output wire cmd_st_valid;
  output wire [WCMD_W-1:0] cmd_st_cmd;
  input wire dma_st_ready;
  output wire cmd_cmp_valid;
  output wire [CCMD_W-1:0] cmd_cmp_cmd;
  input wire opf_cmp_ready;
  input wire dma_desc_valid;
  input wire [DESC_W-1:0] dma_desc_data;
  input wire dma_rd_err;
  input wire [NPU_TAG_W-1:0] dma_rd_err_tag;
  input wire dma_wr_done;
  input wire dma_wr_done_err;
  input wire [NPU_TAG_W-1:0] dma_wr_done_tag;
  input wire dma_wr_done_status;
  input wire dma_idle;
  input wire post_idle;
  output wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  output wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  output wire [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  output wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_act_rows;
  output wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  input wire [SPAD_ACT_SLOTS-1:0] dma_act_fill;
  input wire [SPAD_ACT_SLOTS-1:0] dma_act_row;
  input wire [SPAD_ACT_SLOTS-1:0] dma_act_release;
  input wire [SPAD_WGT_SLOTS-1:0] dma_wgt_fill;
  input wire [SPAD_ACT_SLOTS-1:0] post_act_fill;
  input wire [SPAD_ACT_SLOTS*POST_ROWS_W-1:0] post_act_rows;
  input wire [SPAD_ACT_SLOTS-1:0] opf_act_release;
  input wire [SPAD_WGT_SLOTS-1:0] opf_wgt_release;
  input wire post_layer_done;
  input wire [NPU_TAG_W-1:0] post_layer_done_tag;
  input wire tenc_stat_step;
  input wire tenc_stat_start;
  input wire [NPU_PAIRS_W-1:0] tenc_stat_pairs;
  input wire [NPU_TAG_W-1:0] tenc_stat_tag;
  input wire tenc_stat_wait_drain;
  input wire opf_stat_wait_dma;
  input wire [NPU_TAG_W-1:0] opf_stat_tag;
  input wire post_stat_wait_slot;
  output reg cmd_flush_dma;
  output reg cmd_flush_opf;
  output reg cmd_flush_post;
  output reg cmd_clear_dma;
  output reg cmd_clear_opf;
  output reg cmd_clear_tenc;
  output wire [NPU_LANES-1:0] cmd_clear_lane;
  output reg cmd_clear_pe;
  output reg cmd_clear_post;
  output wire [SPAD_ACT_SLOTS-1:0] cmd_act_slot_use;
  output wire cmd_wgt_use;

  reg [2:0] ctrl_state;
  reg [2:0] ctrl_state_next;
  reg cmd_flush;
  reg cmd_clear;
  reg ctrl_abort_mode;
  reg ctrl_abort_seen;
  reg [1:0] ctrl_settle;
  reg err_valid;
  reg [NPU_TAG_W-1:0] err_tag;
  reg [7:0] err_code;
  reg [7:0] err_layer;
  reg [7:0] err_job;
  reg [7:0] tag_job[0:TAGS-1];
  reg [7:0] tag_layer[0:TAGS-1];

  // Job queue
  wire queue_valid;
  wire queue_ready;
  wire [31:0] queue_addr;
  wire [7:0] queue_count;
  wire [7:0] queue_num;

  wf_cmd_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (cmd_clear),
      .push_valid(regs_push_valid),
      .push_addr (regs_push_addr),
      .push_count(regs_push_count),
      .push_block(cmd_draining || regs_status_pending),
      .push_err  (cmd_push_err),
      .job_valid (queue_valid),
      .job_ready (queue_ready),
      .job_addr  (queue_addr),
      .job_count (queue_count),
      .job_num   (queue_num),
      .qlevel    (cmd_qlevel)
  );

  // Descriptor fetch and check
  wire [31:0] stat_now;
  wire fetch_rd_valid;
  wire [RCMD_W-1:0] fetch_rd_cmd;
  wire fetch_rd_ready;
  wire layer_valid;
  wire layer_ready;
  wire [LCTX_W-1:0] layer_ctx;
  wire layer_first;
  wire layer_last;
  wire [31:0] layer_start;
  wire fetch_err;
  wire [NPU_TAG_W-1:0] fetch_err_tag;
  wire [7:0] fetch_err_code;
  wire tag_write;
  wire [NPU_TAG_W-1:0] tag_write_tag;
  wire [7:0] tag_write_job;
  wire [7:0] tag_write_layer;
  wire [NPU_TAG_W-1:0] check_tag;
  wire check_pending;
  wire fetch_busy;
  wire [NPU_TAG_W-1:0] retire_tag;

  wf_cmd_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (cmd_clear),
      .enable         (regs_enable),
      .halt           (cmd_draining),
      .now            (stat_now),
      .job_valid      (queue_valid),
      .job_ready      (queue_ready),
      .job_addr       (queue_addr),
      .job_count      (queue_count),
      .job_num        (queue_num),
      .rd_valid       (fetch_rd_valid),
      .rd_cmd         (fetch_rd_cmd),
      .rd_ready       (fetch_rd_ready),
      .desc_valid     (dma_desc_valid),
      .desc_data      (dma_desc_data),
      .rd_err         (dma_rd_err),
      .rd_err_tag     (dma_rd_err_tag),
      .retire_tag     (retire_tag),
      .out_valid      (layer_valid),
      .out_ready      (layer_ready),
      .out_ctx        (layer_ctx),
      .out_first      (layer_first),
      .out_last       (layer_last),
      .out_start      (layer_start),
      .err_valid      (fetch_err),
      .err_tag        (fetch_err_tag),
      .err_code       (fetch_err_code),
      .tag_write      (tag_write),
      .tag_write_tag  (tag_write_tag),
      .tag_write_job  (tag_write_job),
      .tag_write_layer(tag_write_layer),
      .check_tag      (check_tag),
      .check_pending  (check_pending),
      .busy           (fetch_busy)
  );

  // Job and layer of every tag in flight
  always @(posedge clk) begin
    if (tag_write) begin
      tag_job[tag_write_tag]   <= tag_write_job;
      tag_layer[tag_write_tag] <= tag_write_layer;
    end
  end

  // Tiling sequencer
  wire [1:0] entry_free;
  wire seq_rd_valid;
  wire [RCMD_W-1:0] seq_rd_cmd;
  wire seq_rd_ready;
  wire seq_wr_valid;
  wire [WCMD_W-1:0] seq_wr_cmd;
  wire seq_wr_last;
  wire seq_wr_ready;
  wire [NUM_W-1:0] stores_done;
  wire seq_busy;
  wire seq_start;

  wf_cmd_seq u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (cmd_clear),
      .flush      (cmd_flush),
      .err_valid  (err_valid),
      .err_tag    (err_tag),
      .in_valid   (layer_valid),
      .in_ready   (layer_ready),
      .in_ctx     (layer_ctx),
      .entry_free (entry_free),
      .start_valid(seq_start),
      .rd_valid   (seq_rd_valid),
      .rd_cmd     (seq_rd_cmd),
      .rd_ready   (seq_rd_ready),
      .wr_valid   (seq_wr_valid),
      .wr_cmd     (seq_wr_cmd),
      .wr_last    (seq_wr_last),
      .wr_ready   (seq_wr_ready),
      .cmp_valid  (cmd_cmp_valid),
      .cmp_cmd    (cmd_cmp_cmd),
      .cmp_ready  (opf_cmp_ready),
      .tok_act_use(tok_act_use),
      .stores_done(stores_done),
      .busy       (seq_busy)
  );

  // Share the read channel, descriptor fetches first
  reg  rd_lock;
  reg  rd_owner_seq;
  wire rd_sel_seq = rd_lock ? rd_owner_seq : !fetch_rd_valid;

  assign cmd_rd_valid = rd_sel_seq ? seq_rd_valid : fetch_rd_valid;
  assign cmd_rd_cmd = rd_sel_seq ? seq_rd_cmd : fetch_rd_cmd;
  assign fetch_rd_ready = dma_rd_ready && !rd_sel_seq;
  assign seq_rd_ready = dma_rd_ready && rd_sel_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lock      <= 1'b0;
      rd_owner_seq <= 1'b0;
    end else begin
      rd_lock      <= cmd_rd_valid && !dma_rd_ready && !cmd_clear;
      rd_owner_seq <= rd_sel_seq;
    end
  end

  // Stores go out once the response tracker has room
  wire track_ready;
  wire wr_push = cmd_wr_valid && dma_wr_ready;

  assign cmd_wr_valid = seq_wr_valid && track_ready;
  assign cmd_wr_cmd   = seq_wr_cmd;
  assign seq_wr_ready = wr_push;

  // Counters and status write-back
  wire stat_earlier_busy;
  wire stat_active;
  wire stat_job_done;

  wf_cmd_stat u_stat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clr                 (cmd_clear),
      .flush               (cmd_flush),
      .now                 (stat_now),
      .start_valid         (seq_start),
      .start_ctx           (layer_ctx),
      .start_first         (layer_first),
      .start_last          (layer_last),
      .start_time          (layer_start),
      .entry_free          (entry_free),
      .wr_push             (wr_push),
      .wr_push_tag         (cmd_wr_cmd[WCMD_TAG_LSB+:WCMD_TAG_W]),
      .wr_push_last        (seq_wr_last),
      .wr_track_ready      (track_ready),
      .status_valid        (cmd_st_valid),
      .status_cmd          (cmd_st_cmd),
      .status_ready        (dma_st_ready),
      .dma_wr_done         (dma_wr_done),
      .dma_wr_done_err     (dma_wr_done_err),
      .dma_wr_done_status  (dma_wr_done_status),
      .post_layer_done     (post_layer_done),
      .post_layer_done_tag (post_layer_done_tag),
      .tenc_stat_step      (tenc_stat_step),
      .tenc_stat_start     (tenc_stat_start),
      .tenc_stat_pairs     (tenc_stat_pairs),
      .tenc_stat_tag       (tenc_stat_tag),
      .tenc_stat_wait_drain(tenc_stat_wait_drain),
      .opf_stat_wait_dma   (opf_stat_wait_dma),
      .opf_stat_tag        (opf_stat_tag),
      .post_stat_wait_slot (post_stat_wait_slot),
      .err_valid           (err_valid),
      .err_tag             (err_tag),
      .stores_done         (stores_done),
      .job_done            (stat_job_done),
      .earlier_busy        (stat_earlier_busy),
      .retire_tag          (retire_tag),
      .active              (stat_active),
      .slot_use            (cmd_act_slot_use),
      .wgt_use             (cmd_wgt_use)
  );

  // Slot tokens
  wf_cmd_tok u_tok (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (cmd_clear),
      .dma_act_fill   (dma_act_fill),
      .post_act_fill  (post_act_fill),
      .opf_act_release(opf_act_release),
      .dma_act_release(dma_act_release),
      .dma_wgt_fill   (dma_wgt_fill),
      .opf_wgt_release(opf_wgt_release),
      .tok_act_use    (tok_act_use),
      .tok_act_full   (tok_act_full),
      .tok_wgt_full   (tok_wgt_full)
  );

  // Landed and stored-ready rows of the slots
  wf_cmd_rows u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (cmd_clear),
      .dma_act_row    (dma_act_row),
      .post_act_rows  (post_act_rows),
      .opf_act_release(opf_act_release),
      .dma_act_release(dma_act_release),
      .tok_act_rows   (tok_act_rows),
      .tok_out_rows   (tok_out_rows)
  );

  // Pick the earliest of this cycle's errors
  wire wr_err = dma_wr_done && dma_wr_done_err;
  wire [NPU_TAG_W-1:0] rd_gap = dma_rd_err_tag - fetch_err_tag;
  wire rd_first = dma_rd_err && (!fetch_err || rd_gap[NPU_TAG_W-1]);
  wire pair_valid = fetch_err || dma_rd_err;
  wire [NPU_TAG_W-1:0] pair_tag = rd_first ? dma_rd_err_tag : fetch_err_tag;
  wire [7:0] pair_code = rd_first ? CODE_AXI_RD : fetch_err_code;
  wire [NPU_TAG_W-1:0] wr_gap = dma_wr_done_tag - pair_tag;
  wire wr_first = wr_err && (!pair_valid || wr_gap[NPU_TAG_W-1]);
  wire cand_valid = pair_valid || wr_err;
  wire [NPU_TAG_W-1:0] cand_tag = wr_first ? dma_wr_done_tag : pair_tag;
  wire [7:0] cand_code = wr_first ? CODE_AXI_WR : pair_code;

  // An earlier layer's error replaces the recorded one
  wire [NPU_TAG_W-1:0] cand_gap = cand_tag - err_tag;
  wire err_take = cand_valid && ((ctrl_state == C_RUN) || (ctrl_state == C_DRAIN)) &&
      !ctrl_abort_mode && (!err_valid || cand_gap[NPU_TAG_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_tag   <= {NPU_TAG_W{1'b0}};
      err_code  <= CODE_OK;
      err_layer <= 8'd0;
      err_job   <= 8'd0;
    end else if (cmd_clear) err_valid <= 1'b0;
    else if (err_take) begin
      err_valid <= 1'b1;
      err_tag   <= cand_tag;
      err_code  <= cand_code;
      err_layer <= tag_layer[cand_tag];
      err_job   <= tag_job[cand_tag];
    end
  end

  // Layers before the failing one must finish before the flush
  wire [NPU_TAG_W-1:0] layer_gap = layer_ctx[LCTX_TAG_LSB+:LCTX_TAG_W] - err_tag;
  wire [NPU_TAG_W-1:0] check_gap = check_tag - err_tag;
  wire earlier_pending = stat_earlier_busy || (layer_valid && layer_gap[NPU_TAG_W-1]) ||
      (check_pending && check_gap[NPU_TAG_W-1]);
  wire abort_now = regs_abort || ctrl_abort_seen;

  // Drain control
  wire ctrl_settled = (ctrl_settle == FLUSH_SETTLE);
  wire ctrl_abort_take = abort_now &&
      ((ctrl_state == C_RUN) || (ctrl_state == C_DRAIN) || (ctrl_state == C_FLUSH));

  always @(*) begin
    ctrl_state_next = ctrl_state;
    case (ctrl_state)
      C_RUN: begin
        if (abort_now) ctrl_state_next = C_FLUSH;
        else if (err_take) ctrl_state_next = C_DRAIN;
      end

      C_DRAIN: begin
        if (abort_now || (!earlier_pending && !err_take)) ctrl_state_next = C_FLUSH;
      end

      C_FLUSH: begin
        if (ctrl_settled && dma_idle && post_idle) ctrl_state_next = C_CLEAR;
      end

      C_CLEAR: ctrl_state_next = C_REPORT;

      default: ctrl_state_next = C_RUN;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state      <= C_RUN;
      ctrl_abort_mode <= 1'b0;
      ctrl_abort_seen <= 1'b0;
      ctrl_settle     <= 2'd0;
    end else begin
      ctrl_state <= ctrl_state_next;
      if (regs_abort) ctrl_abort_seen <= 1'b1;
      if (ctrl_abort_take) begin
        ctrl_abort_mode <= 1'b1;
        ctrl_abort_seen <= 1'b0;
      end
      if (ctrl_state != C_FLUSH) ctrl_settle <= 2'd0;
      else if (!ctrl_settled) ctrl_settle <= ctrl_settle + 2'd1;
      if (ctrl_state == C_REPORT) ctrl_abort_mode <= 1'b0;
    end
  end

  // Flush stays up through the clear so no engine takes a held command
  wire flush_next = (ctrl_state_next == C_FLUSH) || (ctrl_state_next == C_CLEAR);
  wire clear_next = (ctrl_state_next == C_CLEAR);

  // Register one flush and one clear per unit
  // Each copy is kept apart in synthesis, because a single clear net would
  // reach every flop of the block from the state decode in one cycle.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_flush <= 1'b0;
    else cmd_flush <= flush_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_flush_dma <= 1'b0;
    else cmd_flush_dma <= flush_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_flush_opf <= 1'b0;
    else cmd_flush_opf <= flush_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_flush_post <= 1'b0;
    else cmd_flush_post <= flush_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_clear <= 1'b0;
    else cmd_clear <= clear_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_clear_dma <= 1'b0;
    else cmd_clear_dma <= clear_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_clear_opf <= 1'b0;
    else cmd_clear_opf <= clear_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_clear_tenc <= 1'b0;
    else cmd_clear_tenc <= clear_next;
  end

  // Register one more clear per term encoder lane
  // Every lane hands its clear to 16 serializer instances, which synthesis
  // keeps as modules of their own, so one shared copy would drive about 650
  // pins and, through the encoder's ready, the operand fetch pipeline.
  genvar lane;
  generate
    for (lane = 0; lane < NPU_LANES; lane = lane + 1) begin : g_clear_lane
      reg cmd_clear_copy;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cmd_clear_copy <= 1'b0;
        else cmd_clear_copy <= clear_next;
      end

      assign cmd_clear_lane[lane] = cmd_clear_copy;
    end
  endgenerate

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_clear_pe <= 1'b0;
    else cmd_clear_pe <= clear_next;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_clear_post <= 1'b0;
    else cmd_clear_post <= clear_next;
  end

  assign cmd_draining = (ctrl_state != C_RUN);
  assign cmd_ev_error = (ctrl_state == C_REPORT) && !ctrl_abort_mode;
  assign cmd_ev_abort_done = (ctrl_state == C_REPORT) && ctrl_abort_mode;
  assign cmd_ev_job_done = stat_job_done;
  assign cmd_err_code = err_code;
  assign cmd_err_layer = err_layer;
  assign cmd_err_job = err_job;
  assign cmd_busy = queue_valid || fetch_busy || seq_busy || stat_active || cmd_draining;

endmodule
