// Layer counters, layer end and status write-back

module wf_cmd_stat (
    clk,
    rst_n,
    clr,
    flush,
    now,
    start_valid,
    start_ctx,
    start_first,
    start_last,
    start_time,
    entry_free,
    wr_push,
    wr_push_tag,
    wr_push_last,
    wr_track_ready,
    status_valid,
    status_cmd,
    status_ready,
    dma_wr_done,
    dma_wr_done_err,
    dma_wr_done_status,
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
    err_valid,
    err_tag,
    stores_done,
    job_done,
    earlier_busy,
    retire_tag,
    active,
    slot_use,
    wgt_use
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 2;
  localparam integer TRACK_DEPTH = 16;
  localparam integer TRACK_W = 1 + NPU_TAG_W;
  localparam integer STATUS_DEPTH = 2;
  localparam integer STATUS_W = 1 + NPU_TAG_W + AXI_ADDR_W + WCMD_DATA_W;
  localparam integer SENT_DEPTH = AXI_WR_OUTSTANDING;
  localparam integer NUM_W = RCMD_FENCE_W;

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire flush;
  output reg [31:0] now;
  input wire start_valid;
  input wire [LCTX_W-1:0] start_ctx;
  input wire start_first;
  input wire start_last;
  input wire [31:0] start_time;
  output wire [ENTRIES-1:0] entry_free;
  input wire wr_push;
  input wire [NPU_TAG_W-1:0] wr_push_tag;
  input wire wr_push_last;
  output wire wr_track_ready;
  output wire status_valid;
  output reg [WCMD_W-1:0] status_cmd;
  input wire status_ready;
  input wire dma_wr_done;
  input wire dma_wr_done_err;
  input wire dma_wr_done_status;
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
  input wire err_valid;
  input wire [NPU_TAG_W-1:0] err_tag;
  output reg [NUM_W-1:0] stores_done;
  output reg job_done;
  output wire earlier_busy;
  output reg [NPU_TAG_W-1:0] retire_tag;
  output wire active;
  output wire [SPAD_ACT_SLOTS-1:0] slot_use;
  output wire wgt_use;

  // Layer entries, indexed by the low tag bit
  reg [ENTRIES-1:0] ent_valid;
  reg [ENTRIES-1:0] ent_end_seen;
  reg [ENTRIES-1:0] ent_ended;
  reg [ENTRIES-1:0] ent_first;
  reg [ENTRIES-1:0] ent_last;
  reg [ENTRIES-1:0] ent_cas_in;
  reg [ENTRIES-1:0] ent_cas_out;
  reg [NPU_TAG_W-1:0] ent_tag[0:ENTRIES-1];
  reg [31:0] ent_start[0:ENTRIES-1];
  reg [31:0] ent_desc_addr[0:ENTRIES-1];
  reg [SPAD_ACT_SLOTS-1:0] ent_mask[0:ENTRIES-1];
  reg [LCTX_IN_A_W-1:0] ent_in_a[0:ENTRIES-1];
  reg [31:0] ent_stepping[0:ENTRIES-1];
  reg [31:0] ent_dma_wait[0:ENTRIES-1];
  reg [31:0] ent_post_wait[0:ENTRIES-1];
  reg [31:0] ent_steps[0:ENTRIES-1];
  reg [31:0] ent_pairs_lo[0:ENTRIES-1];
  reg [31:0] ent_pairs_hi[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_pairs_carry;
  reg [SPAD_ACT_SLOTS-1:0] cas_hold;
  reg [NPU_TAG_W-1:0] hold_next[0:SPAD_ACT_SLOTS-1];
  reg end_ptr;
  reg [31:0] last_end;
  reg build_pending;
  reg build_entry;
  reg [31:0] build_total;
  reg status_last;
  reg status_held;

  // Register the engine statistics
  reg tenc_step_s1;
  reg tenc_start_s1;
  reg [NPU_PAIRS_W-1:0] tenc_pairs_s1;
  reg [NPU_TAG_W-1:0] tenc_tag_s1;
  reg tenc_wait_drain_s1;
  reg opf_wait_dma_s1;
  reg [NPU_TAG_W-1:0] opf_tag_s1;
  reg post_wait_slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenc_step_s1       <= 1'b0;
      tenc_start_s1      <= 1'b0;
      tenc_pairs_s1      <= {NPU_PAIRS_W{1'b0}};
      tenc_tag_s1        <= {NPU_TAG_W{1'b0}};
      tenc_wait_drain_s1 <= 1'b0;
      opf_wait_dma_s1    <= 1'b0;
      opf_tag_s1         <= {NPU_TAG_W{1'b0}};
      post_wait_slot_s1  <= 1'b0;
      now                <= 32'd0;
    end else begin
      tenc_step_s1       <= tenc_stat_step;
      tenc_start_s1      <= tenc_stat_start;
      tenc_pairs_s1      <= tenc_stat_pairs;
      tenc_tag_s1        <= tenc_stat_tag;
      tenc_wait_drain_s1 <= tenc_stat_wait_drain;
      opf_wait_dma_s1    <= opf_stat_wait_dma;
      opf_tag_s1         <= opf_stat_tag;
      post_wait_slot_s1  <= post_stat_wait_slot;
      now                <= now + 32'd1;
    end
  end

  wire idle_dma_wait = opf_wait_dma_s1 || (tenc_wait_drain_s1 && post_wait_slot_s1);
  wire idle_post_wait = !opf_wait_dma_s1 && tenc_wait_drain_s1 && !post_wait_slot_s1;

  // Track store commands until their responses
  wire track_valid;
  wire done_tile = dma_wr_done && !dma_wr_done_status && track_valid;
  wire track_last;
  wire [NPU_TAG_W-1:0] track_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(TRACK_DEPTH):0] track_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wf_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(wr_push),
      .wr_ready(wr_track_ready),
      .wr_data ({wr_push_last, wr_push_tag}),
      .rd_valid(track_valid),
      .rd_ready(done_tile),
      .rd_data ({track_last, track_tag}),
      .level   (track_level)
  );

  wire done_entry = track_tag[0];
  wire post_entry = post_layer_done_tag[0];

  // Queue built status records
  wire stq_ready;
  wire stq_valid;
  wire stq_pop;
  wire stq_last;
  wire [NPU_TAG_W-1:0] stq_tag;
  wire [AXI_ADDR_W-1:0] stq_addr;
  wire [WCMD_DATA_W-1:0] stq_data;
  wire [STATUS_W-1:0] stq_record;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(STATUS_DEPTH):0] stq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wf_fifo #(
      .WIDTH(STATUS_W),
      .DEPTH(STATUS_DEPTH)
  ) u_status_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(build_pending),
      .wr_ready(stq_ready),
      .wr_data (stq_record),
      .rd_valid(stq_valid),
      .rd_ready(stq_pop),
      .rd_data ({stq_last, stq_tag, stq_addr, stq_data}),
      .level   (stq_level)
  );

  // Track status records handed to the DMA until their responses
  wire sent_ready;
  wire sent_valid;
  wire sent_last;
  wire [NPU_TAG_W-1:0] sent_tag;
  wire done_status = dma_wr_done && dma_wr_done_status && sent_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(SENT_DEPTH):0] sent_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wf_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(status_valid && status_ready),
      .wr_ready(sent_ready),
      .wr_data ({status_last, status_cmd[WCMD_TAG_LSB+:WCMD_TAG_W]}),
      .rd_valid(sent_valid),
      .rd_ready(done_status),
      .rd_data ({sent_last, sent_tag}),
      .level   (sent_level)
  );

  // Send a queued record unless its layer is at or after a failed one
  wire [NPU_TAG_W-1:0] stq_gap = stq_tag - err_tag;
  wire stq_before_err = !err_valid || stq_gap[NPU_TAG_W-1];
  wire status_load = stq_valid && stq_before_err && (!status_held || status_ready);

  assign stq_pop = status_load;
  assign status_valid = status_held && sent_ready;

  wire [NPU_TAG_W-1:0] done_gap = sent_tag - err_tag;
  wire done_before_err = !err_valid || done_gap[NPU_TAG_W-1];

  // Pick the next layer to end, in layer order
  wire [NPU_TAG_W-1:0] end_gap = ent_tag[end_ptr] - err_tag;
  wire end_go = ent_valid[end_ptr] && ent_end_seen[end_ptr] && !ent_ended[end_ptr] &&
      !build_pending && stq_ready && (!err_valid || end_gap[NPU_TAG_W-1]);
  wire [31:0] end_base = ent_first[end_ptr] ? ent_start[end_ptr] : last_end;

  wire [NPU_TAG_W-1:0] start_tag = start_ctx[LCTX_TAG_LSB+:LCTX_TAG_W];
  wire start_entry = start_tag[0];
  wire [LCTX_IN_A_W-1:0] start_in_a = start_ctx[LCTX_IN_A_LSB+:LCTX_IN_A_W];
  wire [LCTX_IN_B_W-1:0] start_in_b = start_ctx[LCTX_IN_B_LSB+:LCTX_IN_B_W];
  wire [LCTX_OUT_A_W-1:0] start_out_a = start_ctx[LCTX_OUT_A_LSB+:LCTX_OUT_A_W];
  wire [LCTX_OUT_B_W-1:0] start_out_b = start_ctx[LCTX_OUT_B_LSB+:LCTX_OUT_B_W];
  wire start_cas_out = start_ctx[LCTX_CAS_OUT_LSB];
  wire [SPAD_ACT_SLOTS-1:0] start_mask = (4'b0001 << start_in_a) | (4'b0001 << start_out_a) |
      ({4{start_ctx[LCTX_IN_DBL_LSB]}} & (4'b0001 << start_in_b)) |
      ({4{start_ctx[LCTX_OUT_DBL_LSB]}} & (4'b0001 << start_out_b));

  // Keep a cascaded map powered until a layer reading its slot ends
  wire [SPAD_ACT_SLOTS-1:0] hold_set = (start_valid && start_cas_out) ? (4'b0001 << start_out_a) : 4'b0000;
  wire [SPAD_ACT_SLOTS-1:0] hold_clear = (end_go && ent_cas_in[end_ptr]) ? (4'b0001 << ent_in_a[end_ptr]) : 4'b0000;

  // Drop a hold whose consumer is at or after a recorded error, and every hold in a flush
  // Such a consumer never starts, or is flushed without ending, so nothing
  // else would release the slot before the drain clears the block.
  wire [SPAD_ACT_SLOTS-1:0] hold_dead;

  genvar slot;
  generate
    for (slot = 0; slot < SPAD_ACT_SLOTS; slot = slot + 1) begin : g_hold
      wire [NPU_TAG_W-1:0] hold_gap = hold_next[slot] - err_tag;

      assign hold_dead[slot] = err_valid && !hold_gap[NPU_TAG_W-1];

      always @(posedge clk) begin
        if (hold_set[slot]) hold_next[slot] <= start_tag + 1'b1;
      end
    end
  endgenerate

  // Entry state
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid     <= {ENTRIES{1'b0}};
      ent_end_seen  <= {ENTRIES{1'b0}};
      ent_ended     <= {ENTRIES{1'b0}};
      end_ptr       <= 1'b0;
      last_end      <= 32'd0;
      build_pending <= 1'b0;
      build_entry   <= 1'b0;
      build_total   <= 32'd0;
      status_held   <= 1'b0;
      stores_done   <= {NUM_W{1'b0}};
      job_done      <= 1'b0;
      cas_hold      <= {SPAD_ACT_SLOTS{1'b0}};
    end else if (clr) begin
      ent_valid     <= {ENTRIES{1'b0}};
      ent_end_seen  <= {ENTRIES{1'b0}};
      ent_ended     <= {ENTRIES{1'b0}};
      end_ptr       <= 1'b0;
      build_pending <= 1'b0;
      status_held   <= 1'b0;
      stores_done   <= {NUM_W{1'b0}};
      job_done      <= 1'b0;
      cas_hold      <= {SPAD_ACT_SLOTS{1'b0}};
    end else begin
      job_done <= 1'b0;

      if (start_valid) begin
        ent_valid[start_entry]    <= 1'b1;
        ent_end_seen[start_entry] <= 1'b0;
        ent_ended[start_entry]    <= 1'b0;
      end

      if (done_tile) stores_done <= stores_done + 1'b1;

      if (done_tile && track_last && ent_valid[done_entry] && (ent_tag[done_entry] == track_tag))
        ent_end_seen[done_entry] <= 1'b1;

      if (post_layer_done && ent_valid[post_entry] && ent_cas_out[post_entry] &&
          (ent_tag[post_entry] == post_layer_done_tag))
        ent_end_seen[post_entry] <= 1'b1;

      if (end_go) begin
        ent_ended[end_ptr] <= 1'b1;
        build_pending      <= 1'b1;
        build_entry        <= end_ptr;
        build_total        <= now - end_base;
        last_end           <= now;
        end_ptr            <= !end_ptr;
      end

      // Free the entry once its record is queued
      if (build_pending) begin
        build_pending <= 1'b0;
        ent_valid[build_entry] <= 1'b0;
      end

      if (status_load) status_held <= 1'b1;
      else if (status_ready) status_held <= 1'b0;

      // Complete a job at the OKAY response of its last status record
      if (done_status) job_done <= sent_last && !dma_wr_done_err && done_before_err;

      if (flush) cas_hold <= {SPAD_ACT_SLOTS{1'b0}};
      else cas_hold <= (cas_hold & ~hold_clear & ~hold_dead) | hold_set;
    end
  end

  // Entry fields and counters
  always @(posedge clk) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (start_valid && (start_entry == index[0])) begin
        ent_tag[index]         <= start_tag;
        ent_first[index]       <= start_first;
        ent_last[index]        <= start_last;
        ent_cas_in[index]      <= start_ctx[LCTX_CAS_IN_LSB];
        ent_cas_out[index]     <= start_cas_out;
        ent_start[index]       <= start_time;
        ent_desc_addr[index]   <= start_ctx[LCTX_DESC_ADDR_LSB+:LCTX_DESC_ADDR_W];
        ent_mask[index]        <= start_mask;
        ent_in_a[index]        <= start_in_a;
        ent_stepping[index]    <= 32'd0;
        ent_dma_wait[index]    <= 32'd0;
        ent_post_wait[index]   <= 32'd0;
        ent_steps[index]       <= 32'd0;
        ent_pairs_lo[index]    <= 32'd0;
        ent_pairs_hi[index]    <= 32'd0;
        ent_pairs_carry[index] <= 1'b0;
      end else if (ent_valid[index] && !ent_ended[index]) begin
        if (tenc_step_s1 && (tenc_tag_s1 == ent_tag[index]))
          ent_stepping[index] <= ent_stepping[index] + 32'd1;
        if (!tenc_step_s1 && (opf_tag_s1 == ent_tag[index]) && idle_dma_wait)
          ent_dma_wait[index] <= ent_dma_wait[index] + 32'd1;
        if (!tenc_step_s1 && (opf_tag_s1 == ent_tag[index]) && idle_post_wait)
          ent_post_wait[index] <= ent_post_wait[index] + 32'd1;
        if (tenc_start_s1 && (tenc_tag_s1 == ent_tag[index])) begin
          ent_steps[index] <= ent_steps[index] + 32'd1;
          {ent_pairs_carry[index], ent_pairs_lo[index]} <=
              {1'b0, ent_pairs_lo[index]} + {16'd0, tenc_pairs_s1};
        end else ent_pairs_carry[index] <= 1'b0;
        ent_pairs_hi[index] <= ent_pairs_hi[index] + {31'd0, ent_pairs_carry[index]};
      end
    end
  end

  // Status record, word 0 in the low bits
  assign stq_record = {
    ent_last[build_entry],
    ent_tag[build_entry],
    ent_desc_addr[build_entry] + DESC_STAT_OFFSET,
    ent_pairs_hi[build_entry],
    ent_pairs_lo[build_entry],
    ent_steps[build_entry],
    ent_post_wait[build_entry],
    ent_dma_wait[build_entry],
    ent_stepping[build_entry],
    build_total,
    {24'd0, CODE_OK}
  };

  always @(posedge clk) begin
    if (status_load) begin
      status_cmd <= {WCMD_W{1'b0}};
      status_cmd[WCMD_KIND_LSB+:WCMD_KIND_W] <= WCMD_STATUS;
      status_cmd[WCMD_TAG_LSB+:WCMD_TAG_W] <= stq_tag;
      status_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W] <= stq_addr;
      status_cmd[WCMD_DATA_LSB+:WCMD_DATA_W] <= stq_data;
      status_last <= stq_last;
    end
  end

  // Advance past each layer whose record has its OKAY response
  // Nothing retires once an error is recorded, so the failing layer stays inside
  // the window of tags that the fetch may hand out until the drain clears it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_tag <= {NPU_TAG_W{1'b0}};
    else if (clr) retire_tag <= {NPU_TAG_W{1'b0}};
    else if (done_status && !dma_wr_done_err && !err_valid) retire_tag <= retire_tag + 1'b1;
  end

  // Layers and records still owed before the failing one
  wire [NPU_TAG_W-1:0] gap0 = ent_tag[0] - err_tag;
  wire [NPU_TAG_W-1:0] gap1 = ent_tag[1] - err_tag;
  wire [NPU_TAG_W-1:0] held_gap = status_cmd[WCMD_TAG_LSB+:WCMD_TAG_W] - err_tag;

  assign earlier_busy = (ent_valid[0] && gap0[NPU_TAG_W-1]) || (ent_valid[1] && gap1[NPU_TAG_W-1]) ||
      (stq_valid && stq_gap[NPU_TAG_W-1]) ||
      (status_held && held_gap[NPU_TAG_W-1]) || (sent_valid && done_gap[NPU_TAG_W-1]);
  assign active = (|ent_valid) || stq_valid || status_held || sent_valid;
  assign entry_free = ~ent_valid;

  wire [ENTRIES-1:0] ent_running = ent_valid & ~ent_ended;

  assign slot_use = ({4{ent_running[0]}} & ent_mask[0]) | ({4{ent_running[1]}} & ent_mask[1]) | cas_hold;
  assign wgt_use = |ent_running;

endmodule
