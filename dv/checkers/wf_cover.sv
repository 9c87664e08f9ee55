// Test plan cover points

module wf_cover #(
    parameter int CCMD_BITS = 1,
    parameter int PASS_BITS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cmd_clear,
    input logic                 cmd_flush,
    input logic                 cmp_valid,
    input logic                 cmp_ready,
    input logic [CCMD_BITS-1:0] cmp_cmd,
    input logic                 pass_valid,
    input logic                 pass_ready,
    input logic [PASS_BITS-1:0] pass,
    input logic                 step_start,
    input logic [          6:0] step_len,
    input logic [          6:0] step_lmin,
    input logic                 post_layer_done,
    input logic [          3:0] post_layer_done_tag,
    input logic [          2:0] ag_state,
    input logic                 ag_raise,
    input logic [          1:0] ag_kind,
    input logic [          3:0] ag_tag,
    input logic                 ag_fence_ok,
    input logic                 aw_store,
    input logic                 post_wait_slot,
    input logic                 tenc_wait_drain,
    input logic                 ev_error,
    input logic [          7:0] err_code,
    input logic                 ev_abort_done,
    input logic                 regs_abort,
    input logic                 cmd_busy,
    input logic                 push_valid,
    input logic [          7:0] push_count,
    input logic                 push_err,
    input logic                 draining,
    input logic                 status_pending,
    input logic [          2:0] qlevel,
    input logic                 job_start,
    input logic [         31:0] araddr,
    input logic [          7:0] arlen,
    input logic                 arvalid,
    input logic                 arready,
    input logic [          1:0] rresp,
    input logic                 rlast,
    input logic                 rvalid,
    input logic                 rready,
    input logic [         31:0] awaddr,
    input logic [          7:0] awlen,
    input logic                 awvalid,
    input logic                 awready,
    input logic [          1:0] bresp,
    input logic                 bvalid,
    input logic                 bready
);

  `include "wf_params.vh"
  `include "wf_ctx.vh"
  `include "wf_desc.vh"

  // The read address generator keeps this encoding for its wait state
  localparam logic [2:0] AgWait = 3'd2;
  localparam int PageBytes = 4096;
  localparam int BeatBytes = 8;
  localparam int LongestStep = 64;

  // Compute command fields
  wire cmp_fire = cmp_valid && cmp_ready;
  wire [LCTX_W-1:0] ctx = cmp_cmd[CCMD_CTX_LSB+:LCTX_W];
  wire [1:0] ctx_op = ctx[LCTX_OP_LSB+:LCTX_OP_W];
  wire [2:0] ctx_prec = {ctx[LCTX_ACT16_LSB], ctx[LCTX_WGT16_LSB], ctx[LCTX_OUT16_LSB]};
  wire [2:0] ctx_kh = ctx[LCTX_KH_LSB+:LCTX_KH_W];
  wire [2:0] ctx_kw = ctx[LCTX_KW_LSB+:LCTX_KW_W];
  wire ctx_s2 = ctx[LCTX_S2_LSB];
  wire [1:0] ctx_pad[4];
  assign ctx_pad[0] = ctx[LCTX_PAD_T_LSB+:LCTX_PAD_T_W];
  assign ctx_pad[1] = ctx[LCTX_PAD_B_LSB+:LCTX_PAD_B_W];
  assign ctx_pad[2] = ctx[LCTX_PAD_L_LSB+:LCTX_PAD_L_W];
  assign ctx_pad[3] = ctx[LCTX_PAD_R_LSB+:LCTX_PAD_R_W];
  wire ctx_in_dbl = ctx[LCTX_IN_DBL_LSB];
  wire [LCTX_NGROUPS_W-1:0] ctx_ngroups = ctx[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W];
  wire [LCTX_TILE_GROUPS_W-1:0] ctx_tile_groups = ctx[LCTX_TILE_GROUPS_LSB+:LCTX_TILE_GROUPS_W];
  wire [LCTX_TAG_W-1:0] ctx_tag = ctx[LCTX_TAG_LSB+:LCTX_TAG_W];
  wire [CCMD_Y0_W-1:0] cmp_y0 = cmp_cmd[CCMD_Y0_LSB+:CCMD_Y0_W];
  wire [CCMD_G0_W-1:0] cmp_g0 = cmp_cmd[CCMD_G0_LSB+:CCMD_G0_W];
  wire ctx_map = (ctx_op != OP_FC);
  wire one_weight_tile = ({{(32 - LCTX_NGROUPS_W) {1'b0}}, ctx_ngroups} <=
                          {{(32 - LCTX_TILE_GROUPS_W) {1'b0}}, ctx_tile_groups});

  // Pass record fields
  wire pass_fire = pass_valid && pass_ready;
  wire [PASS_NROWS_W-1:0] pass_rows = pass[PASS_NROWS_LSB+:PASS_NROWS_W];
  wire [PASS_NCOLS_W-1:0] pass_cols = pass[PASS_NCOLS_LSB+:PASS_NCOLS_W];
  wire [PASS_NF_W-1:0] pass_filters = pass[PASS_NF_LSB+:PASS_NF_W];

  // Operation and precision
  for (genvar op = 0; op < 3; op++) begin : g_op
    for (genvar mode = 0; mode < 8; mode++) begin : g_act_wgt_out
      c_layer :
      cover property (@(posedge clk) disable iff (!rst_n)
                      cmp_fire && ctx_op == op && ctx_prec == mode);
    end
  end

  // Kernel, stride and padding
  for (genvar size = 1; size <= 7; size += 2) begin : g_kernel
    c_kh :
    cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_kh == size);
    c_kw :
    cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_kw == size);
  end

  c_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && !ctx_s2);
  c_stride2 :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_s2);

  for (genvar value = 0; value < 4; value++) begin : g_pad
    c_top :
    cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_pad[0] == value);
    c_bottom :
    cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_pad[1] == value);
    c_left :
    cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_pad[2] == value);
    c_right :
    cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && ctx_pad[3] == value);
  end

  // Partial passes
  c_one_row_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_fire && pass_rows == 1);

  for (genvar cols = 1; cols < NPU_COLS; cols++) begin : g_cols
    c_column_block :
    cover property (@(posedge clk) disable iff (!rst_n) pass_fire && pass_cols == cols);
  end

  c_partial_group :
  cover property (@(posedge clk) disable iff (!rst_n) pass_fire && pass_filters < NPU_ROWS);

  // Step lengths
  c_step_at_lmin :
  cover property (@(posedge clk) disable iff (!rst_n) step_start && step_len == step_lmin);
  c_step_above_lmin :
  cover property (@(posedge clk) disable iff (!rst_n) step_start && step_len > step_lmin);
  c_step_longest :
  cover property (@(posedge clk) disable iff (!rst_n) step_start && step_len == LongestStep);

  // Buffering and weight tiles
  c_single_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_fire && ctx_map && !ctx_in_dbl && cmp_y0 != 0);
  c_double_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_fire && ctx_map && ctx_in_dbl && cmp_y0 != 0);
  c_weight_tiles :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_fire && ctx_map && cmp_g0 != 0);
  c_weight_reuse :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_fire && ctx_map && one_weight_tile && cmp_y0 != 0);

  // Track the newest layer given to compute until the post-processor finishes it
  logic [NPU_TAG_W-1:0] compute_tag;
  logic compute_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compute_tag  <= '0;
      compute_open <= 1'b0;
    end else if (cmd_clear) begin
      compute_open <= 1'b0;
    end else if (cmp_fire) begin
      compute_tag  <= ctx_tag;
      compute_open <= 1'b1;
    end else if (post_layer_done && post_layer_done_tag == compute_tag) begin
      compute_open <= 1'b0;
    end
  end

  // Hold the kind and tag of a raised address because the generator may load its next command
  // before the address is taken
  logic [1:0] ar_kind;
  logic [3:0] ar_tag;
  wire ar_fire = arvalid && arready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_kind <= '0;
      ar_tag  <= '0;
    end else if (ag_raise) begin
      ar_kind <= ag_kind;
      ar_tag  <= ag_tag;
    end
  end

  c_weight_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ar_fire && ar_kind == RCMD_WGT && compute_open && ar_tag != compute_tag);

  // Holds
  wire load_kind = (ag_kind == RCMD_ACT) || (ag_kind == RCMD_FCIN);

  c_fence_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ag_state == AgWait && load_kind && !ag_fence_ok && !cmd_flush);
  c_output_slot_hold :
  cover property (@(posedge clk) disable iff (!rst_n) post_wait_slot);
  c_drain_credit_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tenc_wait_drain);

  // Error codes
  localparam int Codes = 11;
  localparam logic [7:0] CodeList[Codes] = '{
      CODE_AXI_RD,
      CODE_AXI_WR,
      CODE_BAD_OP,
      CODE_BAD_KERNEL,
      CODE_BAD_SHAPE,
      CODE_BAD_TILE,
      CODE_SLOT_CLASH,
      CODE_OVERLAP,
      CODE_CASCADE,
      CODE_ALIGN,
      CODE_WGT_FIT
  };

  for (genvar index = 0; index < Codes; index++) begin : g_code
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) ev_error && err_code == CodeList[index]);
  end

  c_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort && cmd_busy);
  c_abort_done :
  cover property (@(posedge clk) disable iff (!rst_n) ev_abort_done);

  // Response errors by transfer kind; responses return in address order
  logic [1:0] read_kinds[$];
  logic write_stores[$];
  logic rresp_desc, rresp_input, rresp_weight, bresp_store;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kinds.delete();
      write_stores.delete();
      rresp_desc   <= 1'b0;
      rresp_input  <= 1'b0;
      rresp_weight <= 1'b0;
      bresp_store  <= 1'b0;
    end else begin
      rresp_desc   <= 1'b0;
      rresp_input  <= 1'b0;
      rresp_weight <= 1'b0;
      bresp_store  <= 1'b0;

      if (rvalid && rready && read_kinds.size() != 0) begin
        if (rresp != AXI_RESP_OKAY) begin
          rresp_desc   <= read_kinds[0] == RCMD_DESC;
          rresp_weight <= read_kinds[0] == RCMD_WGT;
          rresp_input  <= read_kinds[0] == RCMD_ACT || read_kinds[0] == RCMD_FCIN;
        end
        if (rlast) void'(read_kinds.pop_front());
      end
      if (ar_fire) read_kinds.push_back(ar_kind);

      if (bvalid && bready && write_stores.size() != 0) begin
        bresp_store <= (bresp != AXI_RESP_OKAY) && write_stores[0];
        void'(write_stores.pop_front());
      end
      if (awvalid && awready) write_stores.push_back(aw_store);
    end
  end

  c_rresp_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n) rresp_desc);
  c_rresp_input :
  cover property (@(posedge clk) disable iff (!rst_n) rresp_input);
  c_rresp_weight :
  cover property (@(posedge clk) disable iff (!rst_n) rresp_weight);
  c_bresp_store :
  cover property (@(posedge clk) disable iff (!rst_n) bresp_store);

  // Push refusals, registered to meet the push_err pulse a cycle later
  logic refuse_full, refuse_zero, refuse_drain, refuse_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_full    <= 1'b0;
      refuse_zero    <= 1'b0;
      refuse_drain   <= 1'b0;
      refuse_pending <= 1'b0;
    end else begin
      refuse_full <= push_valid && push_count != 0 && !draining && !status_pending &&
          qlevel == NPU_JOB_DEPTH;
      refuse_zero <= push_valid && push_count == 0;
      refuse_drain <= push_valid && draining;
      refuse_pending <= push_valid && status_pending && !draining;
    end
  end

  c_refuse_full :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_full && push_err);
  c_refuse_zero :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_zero && push_err);
  c_refuse_drain :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_drain && push_err);
  c_refuse_pending :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_pending && push_err);
  c_qlevel_full :
  cover property (@(posedge clk) disable iff (!rst_n) qlevel == NPU_JOB_DEPTH);
  c_push_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) push_valid && job_start);

  // Outstanding bursts and beats seen at the AXI ports
  int read_bursts, read_beats, write_bursts;
  wire r_fire = rvalid && rready;
  wire b_fire = bvalid && bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bursts  <= 0;
      read_beats   <= 0;
      write_bursts <= 0;
    end else begin
      read_bursts <= read_bursts + int'(ar_fire) - int'(r_fire && rlast);
      read_beats <= read_beats + (ar_fire ? int'(arlen) + 1 : 0) - int'(r_fire);
      write_bursts <= write_bursts + int'(awvalid && awready) - int'(b_fire);
    end
  end

  c_read_bursts_8 :
  cover property (@(posedge clk) disable iff (!rst_n) read_bursts == AXI_RD_OUTSTANDING);
  c_read_beats_64 :
  cover property (@(posedge clk) disable iff (!rst_n) read_beats == 64);
  c_write_bursts_8 :
  cover property (@(posedge clk) disable iff (!rst_n) write_bursts == AXI_WR_OUTSTANDING);

  // A short burst that ends on a page boundary, followed by one that starts there
  logic [31:0] read_page_end, write_page_end;
  logic read_cut, write_cut;
  wire [31:0] ar_end = araddr + (32'(arlen) + 1) * BeatBytes;
  wire [31:0] aw_end = awaddr + (32'(awlen) + 1) * BeatBytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_page_end  <= '0;
      write_page_end <= '0;
      read_cut       <= 1'b0;
      write_cut      <= 1'b0;
    end else begin
      if (ar_fire) begin
        read_page_end <= ar_end;
        read_cut <= (ar_end % PageBytes == 0) && (int'(arlen) + 1 < AXI_MAX_BEATS);
      end
      if (awvalid && awready) begin
        write_page_end <= aw_end;
        write_cut <= (aw_end % PageBytes == 0) && (int'(awlen) + 1 < AXI_MAX_BEATS);
      end
    end
  end

  c_read_page_cut :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && read_cut && araddr == read_page_end);
  c_write_page_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
                  awvalid && awready && write_cut && awaddr == write_page_end);

endmodule

bind wf_npu_top wf_cover #(
    .CCMD_BITS(CCMD_W),
    .PASS_BITS(PASS_W)
) u_cover (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .cmd_clear          (cmd_clear_dma),
    .cmd_flush          (cmd_flush_dma),
    .cmp_valid          (cmd_cmp_valid),
    .cmp_ready          (opf_cmp_ready),
    .cmp_cmd            (cmd_cmp_cmd),
    .pass_valid         (opf_pass_valid),
    .pass_ready         (post_pass_ready),
    .pass               (opf_pass),
    .step_start         (u_tenc.tenc_start),
    .step_len           (u_tenc.tenc_len_s4),
    .step_lmin          (u_tenc.tenc_lmin_s1),
    .post_layer_done    (post_layer_done),
    .post_layer_done_tag(post_layer_done_tag),
    .ag_state           (u_dma.u_rd.ag_state),
    .ag_raise           (u_dma.u_rd.ag_raise),
    .ag_kind            (u_dma.u_rd.ag_kind),
    .ag_tag             (u_dma.u_rd.ag_tag),
    .ag_fence_ok        (u_dma.u_rd.ag_fence_ok),
    .aw_store           (u_dma.u_wr.aw_info[0]),
    .post_wait_slot     (post_stat_wait_slot),
    .tenc_wait_drain    (tenc_stat_wait_drain),
    .ev_error           (cmd_ev_error),
    .err_code           (cmd_err_code),
    .ev_abort_done      (cmd_ev_abort_done),
    .regs_abort         (regs_abort),
    .cmd_busy           (cmd_busy),
    .push_valid         (regs_push_valid),
    .push_count         (regs_push_count),
    .push_err           (cmd_push_err),
    .draining           (cmd_draining),
    .status_pending     (regs_status_pending),
    .qlevel             (cmd_qlevel),
    .job_start          (u_cmd.queue_valid && u_cmd.queue_ready),
    .araddr             (araddr),
    .arlen              (arlen),
    .arvalid            (arvalid),
    .arready            (arready),
    .rresp              (rresp),
    .rlast              (rlast),
    .rvalid             (rvalid),
    .rready             (rready),
    .awaddr             (awaddr),
    .awlen              (awlen),
    .awvalid            (awvalid),
    .awready            (awready),
    .bresp              (bresp),
    .bvalid             (bvalid),
    .bready             (bready)
);
