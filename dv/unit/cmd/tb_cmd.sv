// Command processor unit testbench

module tb_cmd;

  `include "wf_params.vh"
  `include "wf_regs.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int JOB_TIMEOUT = 200_000;
  localparam logic [31:0] SENTINEL = 32'hDEAD_BEEF;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  // APB
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  // Unit interconnect
  wire         sys_rst_n;
  wire regs_enable, regs_abort, regs_pwr_en, regs_push_valid, regs_status_pending;
  wire [31:0] regs_push_addr;
  wire [ 7:0] regs_push_count;
  wire cmd_push_err, cmd_ev_job_done, cmd_ev_error, cmd_ev_abort_done;
  wire [7:0] cmd_err_code, cmd_err_layer, cmd_err_job;
  wire cmd_busy, cmd_draining, cmd_flush, cmd_clear, cmd_wgt_use;
  wire [1:0] cmd_flush_copy;
  wire [3:0] cmd_clear_copy;
  wire [NPU_LANES-1:0] cmd_clear_lane;
  wire [2:0] cmd_qlevel;
  wire [3:0] cmd_act_slot_use;
  wire cmd_rd_valid, cmd_wr_valid, cmd_cmp_valid;
  wire [RCMD_W-1:0] cmd_rd_cmd;
  wire [WCMD_W-1:0] cmd_wr_cmd;
  wire cmd_st_valid;
  wire [WCMD_W-1:0] cmd_st_cmd;
  wire [CCMD_W-1:0] cmd_cmp_cmd;
  wire [11:0] tok_act_use;
  wire [3:0] tok_act_full;
  wire [1:0] tok_wgt_full;
  wire [31:0] tok_act_rows;
  wire [31:0] tok_out_rows;

  // Engine model outputs
  logic dma_rd_ready = 1'b0;
  logic dma_wr_ready = 1'b0;
  logic dma_st_ready = 1'b0;
  logic opf_cmp_ready = 1'b0;
  logic dma_desc_valid = 1'b0;
  logic [255:0] dma_desc_data = '0;
  logic dma_rd_err = 1'b0;
  logic [3:0] dma_rd_err_tag = '0;
  logic dma_wr_done = 1'b0;
  logic dma_wr_done_err = 1'b0;
  logic [3:0] dma_wr_done_tag = '0;
  logic dma_wr_done_status = 1'b0;
  logic dma_idle = 1'b1;
  logic post_idle = 1'b1;
  logic [3:0] dma_act_fill = '0;
  logic [3:0] dma_act_row = '0;
  logic [3:0] dma_act_release = '0;
  logic [1:0] dma_wgt_fill = '0;
  logic [3:0] post_act_fill = '0;
  logic [7:0] post_act_rows = '0;
  logic [3:0] opf_act_release = '0;
  logic [1:0] opf_wgt_release = '0;
  logic post_layer_done = 1'b0;
  logic [3:0] post_layer_done_tag = '0;
  logic tenc_stat_step = 1'b0;
  logic tenc_stat_start = 1'b0;
  logic [NPU_PAIRS_W-1:0] tenc_stat_pairs = '0;
  logic [3:0] tenc_stat_tag = '0;
  logic tenc_stat_wait_drain = 1'b0;
  logic opf_stat_wait_dma = 1'b0;
  logic [3:0] opf_stat_tag = '0;
  logic post_stat_wait_slot = 1'b0;

  wf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(sys_rst_n)
  );

  wf_regs u_regs (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (3'd0),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .regs_enable        (regs_enable),
      .regs_abort         (regs_abort),
      .regs_pwr_en        (regs_pwr_en),
      .regs_push_valid    (regs_push_valid),
      .regs_push_addr     (regs_push_addr),
      .regs_push_count    (regs_push_count),
      .regs_status_pending(regs_status_pending),
      .cmd_push_err       (cmd_push_err),
      .cmd_ev_job_done    (cmd_ev_job_done),
      .cmd_ev_error       (cmd_ev_error),
      .cmd_ev_abort_done  (cmd_ev_abort_done),
      .cmd_err_code       (cmd_err_code),
      .cmd_err_layer      (cmd_err_layer),
      .cmd_err_job        (cmd_err_job),
      .cmd_busy           (cmd_busy),
      .cmd_draining       (cmd_draining),
      .cmd_qlevel         (cmd_qlevel),
      .irq                (irq)
  );

  wf_cmd u_cmd (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
      .regs_enable         (regs_enable),
      .regs_abort          (regs_abort),
      .regs_push_valid     (regs_push_valid),
      .regs_push_addr      (regs_push_addr),
      .regs_push_count     (regs_push_count),
      .regs_status_pending (regs_status_pending),
      .cmd_push_err        (cmd_push_err),
      .cmd_ev_job_done     (cmd_ev_job_done),
      .cmd_ev_error        (cmd_ev_error),
      .cmd_ev_abort_done   (cmd_ev_abort_done),
      .cmd_err_code        (cmd_err_code),
      .cmd_err_layer       (cmd_err_layer),
      .cmd_err_job         (cmd_err_job),
      .cmd_busy            (cmd_busy),
      .cmd_draining        (cmd_draining),
      .cmd_qlevel          (cmd_qlevel),
      .cmd_rd_valid        (cmd_rd_valid),
      .cmd_rd_cmd          (cmd_rd_cmd),
      .dma_rd_ready        (dma_rd_ready),
      .cmd_wr_valid        (cmd_wr_valid),
      .cmd_wr_cmd          (cmd_wr_cmd),
      .dma_wr_ready        (dma_wr_ready),
      .cmd_st_valid        (cmd_st_valid),
      .cmd_st_cmd          (cmd_st_cmd),
      .dma_st_ready        (dma_st_ready),
      .cmd_cmp_valid       (cmd_cmp_valid),
      .cmd_cmp_cmd         (cmd_cmp_cmd),
      .opf_cmp_ready       (opf_cmp_ready),
      .dma_desc_valid      (dma_desc_valid),
      .dma_desc_data       (dma_desc_data),
      .dma_rd_err          (dma_rd_err),
      .dma_rd_err_tag      (dma_rd_err_tag),
      .dma_wr_done         (dma_wr_done),
      .dma_wr_done_err     (dma_wr_done_err),
      .dma_wr_done_tag     (dma_wr_done_tag),
      .dma_wr_done_status  (dma_wr_done_status),
      .dma_idle            (dma_idle),
      .post_idle           (post_idle),
      .tok_act_use         (tok_act_use),
      .tok_act_full        (tok_act_full),
      .tok_wgt_full        (tok_wgt_full),
      .tok_act_rows        (tok_act_rows),
      .tok_out_rows        (tok_out_rows),
      .dma_act_fill        (dma_act_fill),
      .dma_act_row         (dma_act_row),
      .dma_act_release     (dma_act_release),
      .dma_wgt_fill        (dma_wgt_fill),
      .post_act_fill       (post_act_fill),
      .post_act_rows       (post_act_rows),
      .opf_act_release     (opf_act_release),
      .opf_wgt_release     (opf_wgt_release),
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
      .cmd_flush_dma       (cmd_flush),
      .cmd_flush_opf       (cmd_flush_copy[0]),
      .cmd_flush_post      (cmd_flush_copy[1]),
      .cmd_clear_dma       (cmd_clear),
      .cmd_clear_opf       (cmd_clear_copy[0]),
      .cmd_clear_tenc      (cmd_clear_copy[1]),
      .cmd_clear_lane      (cmd_clear_lane),
      .cmd_clear_pe        (cmd_clear_copy[2]),
      .cmd_clear_post      (cmd_clear_copy[3]),
      .cmd_act_slot_use    (cmd_act_slot_use),
      .cmd_wgt_use         (cmd_wgt_use)
  );

  // Bookkeeping

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // SoC memory, byte addressed, 32-bit words
  logic [31:0] mem[logic [31:0]];

  function automatic logic [31:0] mem_read(input logic [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 32'd0;
  endfunction

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Model knobs
  int ready_pct = 70;
  int delay_max = 6;
  bit slow_drain = 1'b0;
  bit dma_hold_busy = 1'b0;
  int wr_hold_at = -1;
  bit st_hold = 1'b0;
  logic [31:0] wr_err_addr = 32'hFFFF_FFF0;
  logic [31:0] rd_err_addr = 32'hFFFF_FFF0;
  int response_lag = 0;
  bit desc_hold = 1'b0;
  logic [31:0] desc_hold_addr = 32'hFFFF_FFF0;

  // Descriptor model and reference

  typedef struct {
    int op, act16, wgt16, out16, relu, pool, s2, cas_in, cas_out;
    int kh, kw, pad_t, pad_b, pad_l, pad_r;
    int in_w, in_h, in_c, out_c;
    int tile_rows, tile_groups, in_a, in_b, in_dbl, out_a, out_b, out_dbl;
    longint in_addr, wgt_addr, out_addr;
    int in_pitch, out_pitch, out_pix;
  } desc_t;

  typedef struct {
    int out_w, out_h, st_w, st_h, in_wpp, out_wpp, in_ng, out_ng, in_rw, out_rw;
    int cpk, nchunk, gw, ngroups, out_s2;
  } derived_t;

  function automatic int ceil_div(input longint a, input longint b);
    return int'((a + b - 1) / b);
  endfunction

  function automatic int ng_of(input int wt, input int s2);
    return ceil_div(wt, 8 << s2) << s2;
  endfunction

  function automatic derived_t derive(input desc_t d, input int next_s2);
    derived_t v;
    int s = d.s2 ? 2 : 1;
    bit fc = (d.op == 2);
    bit dw = (d.op == 1);
    v.out_w = fc ? 1 : (d.in_w + d.pad_l + d.pad_r - d.kw) / s + 1;
    v.out_h = fc ? 1 : (d.in_h + d.pad_t + d.pad_b - d.kh) / s + 1;
    v.st_w = d.pool ? v.out_w / 2 : v.out_w;
    v.st_h = d.pool ? v.out_h / 2 : v.out_h;
    v.in_wpp = ceil_div(d.in_c, d.act16 ? 4 : 8);
    v.out_wpp = ceil_div(d.out_c, d.out16 ? 4 : 8);
    v.in_ng = ng_of(d.in_w, d.s2);
    v.out_s2 = d.cas_out ? next_s2 : 0;
    v.out_ng = ng_of(v.st_w, v.out_s2);
    v.in_rw = v.in_wpp * v.in_ng;
    v.out_rw = v.out_wpp * v.out_ng;
    v.cpk = dw ? 1 : ceil_div(d.in_c, 16);
    v.nchunk = fc ? v.cpk : v.cpk * d.kh * d.kw;
    v.gw = 8 + (dw ? d.kh * d.kw * (d.wgt16 ? 2 : 1) : v.nchunk * (d.wgt16 ? 32 : 16));
    v.ngroups = ceil_div(d.out_c, 8);
    return v;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Expected check result, lowest failing code first
  function automatic int ref_code(input desc_t d, input derived_t v, input bit first,
                                  input bit last, input desc_t p, input derived_t pv);
    bit fc = (d.op == 2);
    bit dw = (d.op == 1);
    int s = d.s2 ? 2 : 1;
    longint in_end, out_end;
    int in_rows, st_rows;
    if (d.op == 3 || (fc && (d.pool || d.cas_in))) return CODE_BAD_OP;
    if (d.kh == 0 || d.kw == 0) return CODE_BAD_KERNEL;
    if (fc && (d.kh != 1 || d.kw != 1 || d.pad_t || d.pad_b || d.pad_l || d.pad_r || d.s2))
      return CODE_BAD_KERNEL;
    if (d.in_w == 0 || d.in_h == 0 || d.in_c == 0 || d.out_c == 0) return CODE_BAD_SHAPE;
    if (d.in_w + d.pad_l + d.pad_r < d.kw || d.in_h + d.pad_t + d.pad_b < d.kh)
      return CODE_BAD_SHAPE;
    if (dw && d.in_c != d.out_c) return CODE_BAD_SHAPE;
    if (fc && (d.in_w != 1 || d.in_h != 1)) return CODE_BAD_SHAPE;
    if (!d.cas_in && d.in_pitch < d.in_w * v.in_wpp) return CODE_BAD_SHAPE;
    if (!d.cas_out && (d.out_pix < v.out_wpp || d.out_pitch < v.st_w * d.out_pix))
      return CODE_BAD_SHAPE;
    if (v.st_w == 0 || v.st_h == 0) return CODE_BAD_SHAPE;
    if (!fc) begin
      if (d.tile_rows == 0 || d.tile_rows % 2 == 1 || d.tile_groups == 0) return CODE_BAD_TILE;
      in_rows = d.cas_in ? d.in_h : min2(d.in_h, (d.tile_rows - 1) * s + d.kh);
      if (in_rows * v.in_rw > 192) return CODE_BAD_TILE;
      st_rows = d.cas_out ? v.st_h : (d.pool ? d.tile_rows / 2 : d.tile_rows);
      if (st_rows * v.out_rw > 192) return CODE_BAD_TILE;
    end else begin
      int wpc = d.act16 ? 4 : 2;
      if (ceil_div(v.in_wpp, wpc) > 8 * (192 / wpc) || v.out_wpp > 192) return CODE_BAD_TILE;
    end
    if ((d.in_dbl && d.in_a == d.in_b) || d.in_a == d.out_a || (d.out_dbl && d.in_a == d.out_b) ||
        (d.in_dbl && d.in_b == d.out_a) || (d.in_dbl && d.out_dbl && d.in_b == d.out_b) ||
        (d.out_dbl && d.out_a == d.out_b))
      return CODE_SLOT_CLASH;
    in_end  = d.in_addr + longint'(d.in_h) * d.in_pitch * 8;
    out_end = d.out_addr + longint'(v.st_h) * d.out_pitch * 8;
    if (!d.cas_in && !d.cas_out && d.in_addr < out_end && d.out_addr < in_end) return CODE_OVERLAP;
    if (d.cas_in && (first || !p.cas_out || p.out16 != d.act16 || pv.st_w != d.in_w ||
                     pv.st_h != d.in_h || p.out_c != d.in_c || p.out_a != d.in_a || d.in_dbl ||
                     d.tile_rows < v.out_h))
      return CODE_CASCADE;
    if (d.cas_out && (last || d.out_dbl)) return CODE_CASCADE;
    if (!first && p.cas_out && !d.cas_in) return CODE_CASCADE;
    if (d.in_addr % 8 != 0 || d.wgt_addr % 8 != 0 || d.out_addr % 8 != 0) return CODE_ALIGN;
    if (!fc && min2(d.tile_groups, v.ngroups) * v.gw > 2048) return CODE_WGT_FIT;
    return CODE_OK;
  endfunction

  function automatic void write_desc(input logic [31:0] addr, input desc_t d);
    logic [31:0] w0;
    w0 = 32'(d.op) | 32'(d.act16) << 4 | 32'(d.wgt16) << 5 | 32'(d.out16) << 6 | 32'(d.relu) << 7 |
        32'(d.pool) << 8 | 32'(d.s2) << 9 | 32'(d.cas_in) << 10 | 32'(d.cas_out) << 11 |
        32'(d.kh) << 12 | 32'(d.kw) << 16 | 32'(d.pad_t) << 20 | 32'(d.pad_b) << 22 |
        32'(d.pad_l) << 24 | 32'(d.pad_r) << 26;
    mem[addr] = w0;
    mem[addr+4] = 32'(d.in_w) | 32'(d.in_h) << 16;
    mem[addr+8] = 32'(d.in_c) | 32'(d.out_c) << 16;
    mem[addr+12]   = 32'(d.tile_rows) | 32'(d.tile_groups) << 8 | 32'(d.in_a) << 16 |
        32'(d.in_b) << 18 | 32'(d.in_dbl) << 20 | 32'(d.out_a) << 24 | 32'(d.out_b) << 26 |
        32'(d.out_dbl) << 28;
    mem[addr+16] = 32'(d.in_addr);
    mem[addr+20] = 32'(d.wgt_addr);
    mem[addr+24] = 32'(d.out_addr);
    mem[addr+28] = 32'(d.in_pitch) | 32'(d.out_pitch) << 12 | 32'(d.out_pix) << 24;
    for (int i = 0; i < 8; i++) mem[addr+32+4*i] = SENTINEL;
  endfunction

  // Reference state, reset with the block
  typedef struct {
    logic [RCMD_W-1:0] cmd;
    bit fence_exact;
    int fence_all;
    int drop_num;
    int old_num;
  } rd_exp_t;

  rd_exp_t exp_rd[$];
  logic [CCMD_W-1:0] exp_cmp[$];
  logic [WCMD_W-1:0] exp_wr[$];
  logic [31:0] exp_desc_addr[$];
  int exp_desc_tag[$];

  int ref_tag;
  int ref_issue[4];
  int ref_wgt_ptr;
  int ref_store_next;
  int ref_cas_ticket;
  bit ref_dropped;
  longint ref_store_lo[$];
  longint ref_store_hi[$];
  int ref_store_num[$];
  int ref_store_count;
  int ref_drop_num;
  longint ref_old_lo[$];
  longint ref_old_hi[$];
  int ref_old_num[$];

  function automatic void ref_reset();
    ref_tag = 0;
    foreach (ref_issue[i]) ref_issue[i] = 0;
    ref_wgt_ptr = 0;
    ref_store_next = 0;
    ref_cas_ticket = 0;
    ref_dropped = 1'b0;
    ref_store_lo.delete();
    ref_store_hi.delete();
    ref_store_num.delete();
    ref_store_count = 0;
    ref_drop_num = -1;
    ref_old_lo.delete();
    ref_old_hi.delete();
    ref_old_num.delete();
    exp_rd.delete();
    exp_cmp.delete();
    exp_wr.delete();
    exp_desc_addr.delete();
    exp_desc_tag.delete();
  endfunction

  function automatic logic [LCTX_W-1:0] pack_ctx(input desc_t d, input derived_t v, input int tag,
                                                 input logic [31:0] desc_addr);
    logic [LCTX_W-1:0] c = '0;
    c[LCTX_OP_LSB+:LCTX_OP_W] = d.op;
    c[LCTX_ACT16_LSB] = d.act16;
    c[LCTX_WGT16_LSB] = d.wgt16;
    c[LCTX_OUT16_LSB] = d.out16;
    c[LCTX_RELU_LSB] = d.relu;
    c[LCTX_POOL_LSB] = d.pool;
    c[LCTX_S2_LSB] = d.s2;
    c[LCTX_CAS_IN_LSB] = d.cas_in;
    c[LCTX_CAS_OUT_LSB] = d.cas_out;
    c[LCTX_OUT_S2_LSB] = v.out_s2;
    c[LCTX_KH_LSB+:LCTX_KH_W] = d.kh;
    c[LCTX_KW_LSB+:LCTX_KW_W] = d.kw;
    c[LCTX_PAD_T_LSB+:LCTX_PAD_T_W] = d.pad_t;
    c[LCTX_PAD_B_LSB+:LCTX_PAD_B_W] = d.pad_b;
    c[LCTX_PAD_L_LSB+:LCTX_PAD_L_W] = d.pad_l;
    c[LCTX_PAD_R_LSB+:LCTX_PAD_R_W] = d.pad_r;
    c[LCTX_IN_W_LSB+:LCTX_IN_W_W] = d.in_w;
    c[LCTX_IN_H_LSB+:LCTX_IN_H_W] = d.in_h;
    c[LCTX_IN_C_LSB+:LCTX_IN_C_W] = d.in_c;
    c[LCTX_OUT_W_LSB+:LCTX_OUT_W_W] = v.out_w;
    c[LCTX_OUT_H_LSB+:LCTX_OUT_H_W] = v.out_h;
    c[LCTX_OUT_C_LSB+:LCTX_OUT_C_W] = d.out_c;
    c[LCTX_ST_W_LSB+:LCTX_ST_W_W] = v.st_w;
    c[LCTX_ST_H_LSB+:LCTX_ST_H_W] = v.st_h;
    c[LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W] = v.in_wpp;
    c[LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W] = v.out_wpp;
    c[LCTX_IN_NG_LSB+:LCTX_IN_NG_W] = v.in_ng;
    c[LCTX_OUT_NG_LSB+:LCTX_OUT_NG_W] = v.out_ng;
    c[LCTX_IN_RW_LSB+:LCTX_IN_RW_W] = v.in_rw;
    c[LCTX_OUT_RW_LSB+:LCTX_OUT_RW_W] = v.out_rw;
    c[LCTX_CPK_LSB+:LCTX_CPK_W] = v.cpk;
    c[LCTX_NCHUNK_LSB+:LCTX_NCHUNK_W] = v.nchunk;
    c[LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W] = v.gw;
    c[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W] = v.ngroups;
    c[LCTX_TILE_ROWS_LSB+:LCTX_TILE_ROWS_W] = d.tile_rows;
    c[LCTX_TILE_GROUPS_LSB+:LCTX_TILE_GROUPS_W] = d.tile_groups;
    c[LCTX_IN_A_LSB+:LCTX_IN_A_W] = d.in_a;
    c[LCTX_IN_B_LSB+:LCTX_IN_B_W] = d.in_b;
    c[LCTX_IN_DBL_LSB] = d.in_dbl;
    c[LCTX_OUT_A_LSB+:LCTX_OUT_A_W] = d.out_a;
    c[LCTX_OUT_B_LSB+:LCTX_OUT_B_W] = d.out_b;
    c[LCTX_OUT_DBL_LSB] = d.out_dbl;
    c[LCTX_IN_ADDR_LSB+:LCTX_IN_ADDR_W] = 32'(d.in_addr);
    c[LCTX_WGT_ADDR_LSB+:LCTX_WGT_ADDR_W] = 32'(d.wgt_addr);
    c[LCTX_OUT_ADDR_LSB+:LCTX_OUT_ADDR_W] = 32'(d.out_addr);
    c[LCTX_IN_PITCH_LSB+:LCTX_IN_PITCH_W] = d.in_pitch;
    c[LCTX_OUT_PITCH_LSB+:LCTX_OUT_PITCH_W] = d.out_pitch;
    c[LCTX_OUT_PIX_LSB+:LCTX_OUT_PIX_W] = d.out_pix;
    c[LCTX_DESC_ADDR_LSB+:LCTX_DESC_ADDR_W] = desc_addr;
    c[LCTX_TAG_LSB+:LCTX_TAG_W] = tag;
    return c;
  endfunction

  // Fence of a load from the reference store table
  function automatic void ref_load(input desc_t d, input int kind, input int tag,
                                   input longint addr, input int slot, input int ticket,
                                   input int rows, input int words, input int pixels, input int wpp,
                                   input int s2, input int ng, input int rw);
    rd_exp_t e;
    longint lo = addr;
    longint hi = addr + longint'(rows) * d.in_pitch * 8;
    int fence = -1;
    for (int i = ref_store_lo.size() - 1; i >= 0; i--) begin
      if (fence < 0 && hi > lo && ref_store_hi[i] > ref_store_lo[i] && lo < ref_store_hi[i] &&
          ref_store_lo[i] < hi)
        fence = ref_store_num[i] + 1;
    end
    e.cmd = '0;
    e.cmd[RCMD_KIND_LSB+:RCMD_KIND_W] = kind;
    e.cmd[RCMD_TAG_LSB+:RCMD_TAG_W] = tag;
    e.cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W] = 32'(addr);
    e.cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W] = slot;
    e.cmd[RCMD_TICKET_LSB+:RCMD_TICKET_W] = ticket;
    e.cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W] = words;
    e.cmd[RCMD_ROWS_LSB+:RCMD_ROWS_W] = rows;
    e.cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W] = pixels;
    e.cmd[RCMD_WPP_LSB+:RCMD_WPP_W] = wpp;
    e.cmd[RCMD_PITCH_LSB+:RCMD_PITCH_W] = d.in_pitch;
    e.cmd[RCMD_S2_LSB] = s2;
    e.cmd[RCMD_NG_LSB+:RCMD_NG_W] = ng;
    e.cmd[RCMD_RW_LSB+:RCMD_RW_W] = rw;
    e.cmd[RCMD_ACT16_LSB] = d.act16;
    e.fence_exact = (fence >= 0);
    e.fence_all = ref_dropped ? ref_store_next : -1;
    if (fence >= 0) e.cmd[RCMD_FENCE_LSB+:RCMD_FENCE_W] = fence;

    // Count stores from the last clear, and find the newest dropped store the load overlaps
    e.drop_num = ref_drop_num;
    e.old_num = -1;
    foreach (ref_old_num[i])
    if (hi > lo && ref_old_hi[i] > ref_old_lo[i] && lo < ref_old_hi[i] && ref_old_lo[i] < hi)
      e.old_num = ref_old_num[i];
    exp_rd.push_back(e);
  endfunction

  function automatic void ref_wgt(input int tag, input longint addr, input int words);
    rd_exp_t e;
    e.cmd = '0;
    e.cmd[RCMD_KIND_LSB+:RCMD_KIND_W] = RCMD_WGT;
    e.cmd[RCMD_TAG_LSB+:RCMD_TAG_W] = tag;
    e.cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W] = 32'(addr);
    e.cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W] = ref_wgt_ptr;
    e.cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W] = words;
    e.fence_exact = 1'b1;
    e.fence_all = -1;
    e.drop_num = -1;
    e.old_num = -1;
    exp_rd.push_back(e);
    ref_wgt_ptr ^= 1;
  endfunction

  function automatic void ref_store(input desc_t d, input derived_t v, input int tag,
                                    input longint addr, input int slot, input int ticket,
                                    input int rows);
    logic [WCMD_W-1:0] w = '0;
    w[WCMD_KIND_LSB+:WCMD_KIND_W] = WCMD_TILE;
    w[WCMD_TAG_LSB+:WCMD_TAG_W] = tag;
    w[WCMD_ADDR_LSB+:WCMD_ADDR_W] = 32'(addr);
    w[WCMD_SLOT_LSB+:WCMD_SLOT_W] = slot;
    w[WCMD_TICKET_LSB+:WCMD_TICKET_W] = ticket;
    w[WCMD_ROWS_LSB+:WCMD_ROWS_W] = rows;
    w[WCMD_PIXELS_LSB+:WCMD_PIXELS_W] = v.st_w;
    w[WCMD_WPP_LSB+:WCMD_WPP_W] = v.out_wpp;
    w[WCMD_PITCH_LSB+:WCMD_PITCH_W] = d.out_pitch;
    w[WCMD_PIX_LSB+:WCMD_PIX_W] = d.out_pix;
    w[WCMD_NG_LSB+:WCMD_NG_W] = v.out_ng;
    w[WCMD_RW_LSB+:WCMD_RW_W] = v.out_rw;
    exp_wr.push_back(w);
    ref_store_lo.push_back(addr);
    ref_store_hi.push_back(addr + longint'(rows) * d.out_pitch * 8);
    ref_store_num.push_back(ref_store_next);
    if (ref_store_lo.size() > 8) begin
      ref_dropped = 1'b1;
      ref_drop_num = ref_store_count - 8;
      ref_old_lo.push_back(ref_store_lo.pop_front());
      ref_old_hi.push_back(ref_store_hi.pop_front());
      ref_old_num.push_back(ref_drop_num);
      void'(ref_store_num.pop_front());
    end
    ref_store_next = (ref_store_next + 1) % 256;
    ref_store_count++;
  endfunction

  function automatic logic [CCMD_W-1:0] ref_cmp(
      input logic [LCTX_W-1:0] ctx, input int y0, input int rows, input int in_row0,
      input int in_slot, input int in_ticket, input int in_release, input int g0, input int groups,
      input int wgt_slot, input int wgt_release, input int out_slot, input int out_ticket,
      input int out_first, input int out_last, input int out_row0, input int layer_last);
    logic [CCMD_W-1:0] c = '0;
    c[CCMD_CTX_LSB+:CCMD_CTX_W] = ctx;
    c[CCMD_Y0_LSB+:CCMD_Y0_W] = y0;
    c[CCMD_ROWS_LSB+:CCMD_ROWS_W] = rows;
    c[CCMD_IN_ROW0_LSB+:CCMD_IN_ROW0_W] = in_row0;
    c[CCMD_IN_SLOT_LSB+:CCMD_IN_SLOT_W] = in_slot;
    c[CCMD_IN_TICKET_LSB+:CCMD_IN_TICKET_W] = in_ticket;
    c[CCMD_IN_RELEASE_LSB] = in_release;
    c[CCMD_G0_LSB+:CCMD_G0_W] = g0;
    c[CCMD_GROUPS_LSB+:CCMD_GROUPS_W] = groups;
    c[CCMD_WGT_SLOT_LSB] = wgt_slot;
    c[CCMD_WGT_RELEASE_LSB] = wgt_release;
    c[CCMD_OUT_SLOT_LSB+:CCMD_OUT_SLOT_W] = out_slot;
    c[CCMD_OUT_TICKET_LSB+:CCMD_OUT_TICKET_W] = out_ticket;
    c[CCMD_OUT_FIRST_LSB] = out_first;
    c[CCMD_OUT_LAST_LSB] = out_last;
    c[CCMD_OUT_ROW0_LSB+:CCMD_OUT_ROW0_W] = out_row0;
    c[CCMD_LAYER_LAST_LSB] = layer_last;
    return c;
  endfunction

  function automatic int take_ticket(input int slot);
    int t = ref_issue[slot];
    ref_issue[slot] = (ref_issue[slot] + 1) % 8;
    return t;
  endfunction

  // Expected command stream of one checked layer
  function automatic void ref_layer(input desc_t d, input derived_t v, input int tag,
                                    input logic [31:0] desc_addr);
    logic [LCTX_W-1:0] ctx = pack_ctx(d, v, tag, desc_addr);
    int s = d.s2 ? 2 : 1;
    int t = d.tile_rows;
    int tg = d.tile_groups;
    int nrt, ngt, in_ticket, out_ticket, wslot;
    if (d.op == 2) begin
      longint total = longint'(v.ngroups) * v.gw;
      longint off = 0;
      int first_slot = ref_wgt_ptr;
      in_ticket = take_ticket(d.in_a);
      ref_load(d, RCMD_FCIN, tag, d.in_addr, d.in_a, in_ticket, 1, v.in_wpp, 1, v.in_wpp, 0, 0, 0);
      while (off < total) begin
        int words = (total - off > 2048) ? 2048 : int'(total - off);
        ref_wgt(tag, d.wgt_addr + off * 8, words);
        off += words;
      end
      out_ticket = take_ticket(d.out_a);
      if (d.cas_out) ref_cas_ticket = out_ticket;
      exp_cmp.push_back(ref_cmp(
                        ctx,
                        0,
                        1,
                        0,
                        d.in_a,
                        in_ticket,
                        1,
                        0,
                        v.ngroups,
                        first_slot,
                        1,
                        d.out_a,
                        out_ticket,
                        1,
                        1,
                        0,
                        1
                        ));
      if (!d.cas_out) ref_store(d, v, tag, d.out_addr, d.out_a, out_ticket, 1);
      return;
    end
    nrt = ceil_div(v.out_h, t);
    ngt = ceil_div(v.ngroups, tg);
    wslot = 0;
    out_ticket = 0;
    for (int rt = 0; rt < nrt; rt++) begin
      int y0 = rt * t;
      int rows = min2(t, v.out_h - y0);
      int in_row0 = (y0 * s - d.pad_t > 0) ? y0 * s - d.pad_t : 0;
      int in_end = min2(d.in_h, (y0 + rows - 1) * s - d.pad_t + d.kh);
      int in_rows = (in_end - in_row0 > 0) ? in_end - in_row0 : 0;
      int in_slot = (d.in_dbl && rt % 2 == 1) ? d.in_b : d.in_a;
      int out_slot = (d.out_dbl && rt % 2 == 1) ? d.out_b : d.out_a;
      int st_row0 = d.pool ? y0 / 2 : y0;
      int st_rows = d.pool ? rows / 2 : rows;
      if (d.cas_in) in_ticket = ref_cas_ticket;
      else begin
        // The first weight tile is read ahead of the first input rows
        if (rt == 0) begin
          wslot = ref_wgt_ptr;
          ref_wgt(tag, d.wgt_addr, min2(tg, v.ngroups) * v.gw);
        end
        in_ticket = take_ticket(in_slot);
        ref_load(d, RCMD_ACT, tag, d.in_addr + longint'(in_row0) * d.in_pitch * 8, in_slot,
                 in_ticket, in_rows, 0, d.in_w, v.in_wpp, d.s2, v.in_ng, v.in_rw);
      end
      for (int gt = 0; gt < ngt; gt++) begin
        int g0 = gt * tg;
        int groups = min2(tg, v.ngroups - g0);
        bit first_out = d.cas_out ? (rt == 0 && gt == 0) : (gt == 0);
        bit last_out = d.cas_out ? (rt == nrt - 1 && gt == ngt - 1) : (gt == ngt - 1);
        if ((ngt > 1 || rt == 0) && !(rt == 0 && gt == 0 && !d.cas_in)) begin
          wslot = ref_wgt_ptr;
          ref_wgt(tag, d.wgt_addr + longint'(g0) * v.gw * 8, groups * v.gw);
        end
        if (first_out) out_ticket = take_ticket(out_slot);
        exp_cmp.push_back(ref_cmp(
                          ctx,
                          y0,
                          rows,
                          d.cas_in ? 0 : in_row0,
                          in_slot,
                          in_ticket,
                          gt == ngt - 1,
                          g0,
                          groups,
                          wslot,
                          (ngt > 1 || rt == nrt - 1),
                          out_slot,
                          out_ticket,
                          first_out,
                          last_out,
                          d.cas_out ? 0 : st_row0,
                          (rt == nrt - 1 && gt == ngt - 1)
                          ));
      end
      if (d.cas_out) ref_cas_ticket = out_ticket;
      else
        ref_store(d, v, tag, d.out_addr + longint'(st_row0) * d.out_pitch * 8, out_slot, out_ticket,
                  st_rows);
    end
  endfunction

  // Job bookkeeping
  typedef struct {
    logic [31:0] addr;
    int count;
    int num;
    int fail_layer;
    int fail_code;
    int tags[$];
    int rd_mark[$];
    int cmp_mark[$];
    int wr_mark[$];
  } job_t;

  job_t jobs[$];
  int next_job_num = 0;

  // Build the reference for a job and return the layer that fails, or -1
  function automatic int plan_job(input logic [31:0] addr, input desc_t layers[$], ref job_t job);
    desc_t p;
    derived_t pv;
    job.addr = addr;
    job.count = layers.size();
    job.fail_layer = -1;
    job.fail_code = CODE_OK;
    job.tags.delete();
    job.rd_mark.delete();
    job.cmp_mark.delete();
    job.wr_mark.delete();
    for (int i = 0; i < layers.size(); i++) begin
      int next_s2 = (layers[i].cas_out && i + 1 < layers.size()) ? layers[i+1].s2 : 0;
      derived_t v = derive(layers[i], next_s2);
      int code = ref_code(layers[i], v, i == 0, i == layers.size() - 1, p, pv);
      logic [31:0] daddr = addr + 32'(64 * i);
      write_desc(daddr, layers[i]);
      exp_desc_addr.push_back(daddr);
      exp_desc_tag.push_back(ref_tag);
      job.tags.push_back(ref_tag);
      if (code != CODE_OK) begin
        job.fail_layer = i;
        job.fail_code  = code;
        if (layers[i].cas_out && i + 1 < layers.size()) begin
          exp_desc_addr.push_back(daddr + 64);
          exp_desc_tag.push_back((ref_tag + 1) % 16);
        end
        ref_tag = (ref_tag + 1) % 16;
        return i;
      end
      ref_layer(layers[i], v, ref_tag, daddr);
      job.rd_mark.push_back(exp_rd.size());
      job.cmp_mark.push_back(exp_cmp.size());
      job.wr_mark.push_back(exp_wr.size());
      ref_tag = (ref_tag + 1) % 16;
      p = layers[i];
      pv = v;
    end
    return -1;
  endfunction

  // Command monitors

  int rd_seen = 0, cmp_seen = 0, wr_seen = 0;
  int stores_done_model = 0;

  // Store responses since the last clear, also as they stood FENCE_LAG cycles ago. The
  // block samples its completed-store count at least two cycles behind this model.
  localparam int FENCE_LAG = 4;
  int stores_done_total = 0;
  int done_hist[FENCE_LAG];
  int seq_rd_floor = 0;

  always @(posedge clk) begin
    if (cmd_clear) begin
      foreach (done_hist[i]) done_hist[i] <= 0;
    end else begin
      for (int i = FENCE_LAG - 1; i > 0; i--) done_hist[i] <= done_hist[i-1];
      done_hist[0] <= stores_done_total;
    end
  end

  always @(posedge clk) begin
    if (sys_rst_n && cmd_rd_valid && dma_rd_ready) begin
      automatic logic [1:0] kind = cmd_rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W];
      if (kind == RCMD_DESC) begin
        if (exp_desc_addr.size() == 0) fail("unexpected descriptor fetch");
        else begin
          automatic logic [31:0] a = exp_desc_addr.pop_front();
          automatic int tg = exp_desc_tag.pop_front();
          if (cmd_rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W] != a || cmd_rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W] != tg ||
              cmd_rd_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W] != DESC_CFG_BEATS)
            fail($sformatf(
                 "descriptor fetch %h tag %0d, expected %h tag %0d",
                 cmd_rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W],
                 cmd_rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W],
                 a,
                 tg
                 ));
          stat_clear(tg);
        end
      end else if (!cmd_flush) begin
        rd_seen++;
        if (exp_rd.size() == 0) fail($sformatf("unexpected read command kind %0d", kind));
        else begin
          automatic rd_exp_t e = exp_rd.pop_front();
          automatic logic [RCMD_W-1:0] got = cmd_rd_cmd;
          automatic logic [7:0] fence = got[RCMD_FENCE_LSB+:RCMD_FENCE_W];
          automatic logic [7:0] gap = 8'(stores_done_model) - fence;
          automatic logic [7:0] old_gap = fence - 8'(e.old_num + 1);

          // The block built this command after the previous one was taken, so every
          // response counted in the floor was visible to it
          automatic bit drop_answered = (e.drop_num >= 0) && (seq_rd_floor > e.drop_num);
          seq_rd_floor = done_hist[FENCE_LAG-1];

          // An overlapping store that has left the table must still hold back the load
          if (e.old_num >= 0 && stores_done_total <= e.old_num && old_gap[7])
            fail($sformatf(
                 "load fence %0d passes store %0d, which overlaps it and has no response",
                 fence,
                 e.old_num
                 ));
          if (!e.fence_exact) begin
            // A dropped store that may still be pending makes the load wait for every store,
            // but once every dropped store has its response only overlapping stores count
            if (gap[7] && !(e.fence_all >= 0 && fence == 8'(e.fence_all) && !drop_answered))
              fail($sformatf(
                   "load fence %0d waits with no overlapping store pending (done %0d, dropped %0d %s)",
                   fence,
                   stores_done_model,
                   e.drop_num,
                   drop_answered ? "answered" : "pending"
                   ));
            got[RCMD_FENCE_LSB+:RCMD_FENCE_W] = '0;
          end
          if (got != e.cmd)
            fail($sformatf(
                 "read command mismatch\n  got %s\n  exp %s", rcmd_text(got), rcmd_text(e.cmd)));
        end
      end
    end
    if (sys_rst_n && cmd_cmp_valid && opf_cmp_ready && !cmd_flush) begin
      cmp_seen++;
      if (exp_cmp.size() == 0) fail("unexpected compute command");
      else begin
        automatic logic [CCMD_W-1:0] e = exp_cmp.pop_front();
        if (cmd_cmp_cmd != e) begin
          fail($sformatf("compute command mismatch\n  got %h\n  exp %h", cmd_cmp_cmd, e));
          for (int b = 0; b < CCMD_W; b++)
          if (cmd_cmp_cmd[b] !== e[b]) $display("    bit %0d differs", b);
        end
      end
    end
    if (sys_rst_n && cmd_wr_valid && dma_wr_ready && !cmd_flush) begin
      wr_seen++;
      if (exp_wr.size() == 0) fail("unexpected store command");
      else begin
        automatic logic [WCMD_W-1:0] e = exp_wr.pop_front();
        if (cmd_wr_cmd != e)
          fail($sformatf("store command mismatch\n  got %h\n  exp %h", cmd_wr_cmd, e));
      end
    end
  end

  function automatic string rcmd_text(input logic [RCMD_W-1:0] c);
    return $sformatf(
        "kind %0d tag %0d addr %h slot %0d ticket %0d words %0d rows %0d pixels %0d wpp %0d pitch %0d s2 %0d ng %0d rw %0d act16 %0d fence %0d",
        c[RCMD_KIND_LSB+:RCMD_KIND_W],
        c[RCMD_TAG_LSB+:RCMD_TAG_W],
        c[RCMD_ADDR_LSB+:RCMD_ADDR_W],
        c[RCMD_SLOT_LSB+:RCMD_SLOT_W],
        c[RCMD_TICKET_LSB+:RCMD_TICKET_W],
        c[RCMD_WORDS_LSB+:RCMD_WORDS_W],
        c[RCMD_ROWS_LSB+:RCMD_ROWS_W],
        c[RCMD_PIXELS_LSB+:RCMD_PIXELS_W],
        c[RCMD_WPP_LSB+:RCMD_WPP_W],
        c[RCMD_PITCH_LSB+:RCMD_PITCH_W],
        c[RCMD_S2_LSB],
        c[RCMD_NG_LSB+:RCMD_NG_W],
        c[RCMD_RW_LSB+:RCMD_RW_W],
        c[RCMD_ACT16_LSB],
        c[RCMD_FENCE_LSB+:RCMD_FENCE_W]
    );
  endfunction

  // Engine statistics seen by the command processor, by tag
  longint mon_pairs[16];
  int mon_steps[16], mon_stepping[16], mon_dma_wait[16], mon_post_wait[16];

  function automatic void stat_clear(input int tag);
    mon_pairs[tag] = 0;
    mon_steps[tag] = 0;
    mon_stepping[tag] = 0;
    mon_dma_wait[tag] = 0;
    mon_post_wait[tag] = 0;
  endfunction

  always @(posedge clk) begin
    if (tenc_stat_step) mon_stepping[tenc_stat_tag]++;
    if (tenc_stat_start) begin
      mon_steps[tenc_stat_tag]++;
      mon_pairs[tenc_stat_tag] += longint'(tenc_stat_pairs);
    end
    if (!tenc_stat_step && (opf_stat_wait_dma || (tenc_stat_wait_drain && post_stat_wait_slot)))
      mon_dma_wait[opf_stat_tag]++;
    else if (!tenc_stat_step && tenc_stat_wait_drain && !post_stat_wait_slot)
      mon_post_wait[opf_stat_tag]++;
  end

  // Event counters
  int ev_job_done = 0, ev_error = 0, ev_abort = 0, ev_push_err = 0;
  logic [7:0] last_err_code, last_err_layer, last_err_job;

  always @(posedge clk) begin
    if (!sys_rst_n) begin
    end else if (cmd_ev_job_done) ev_job_done++;
    if (sys_rst_n && cmd_ev_abort_done) ev_abort++;
    if (sys_rst_n && cmd_push_err) ev_push_err++;
    if (sys_rst_n && cmd_ev_error) begin
      ev_error++;
      last_err_code  <= cmd_err_code;
      last_err_layer <= cmd_err_layer;
      last_err_job   <= cmd_err_job;
    end
  end

  // Every unit's copy of flush and clear matches the one the monitors follow
  always @(posedge clk) begin
    if (sys_rst_n && (cmd_flush_copy != {2{cmd_flush}})) $fatal(1, "flush copies differ");
    if (sys_rst_n && (cmd_clear_copy != {4{cmd_clear}})) $fatal(1, "clear copies differ");
    if (sys_rst_n && (cmd_clear_lane != {NPU_LANES{cmd_clear}})) $fatal(1, "lane clear copies differ");
  end

  // Abort pulses that land in the flush
  bit flush_abort_seen = 1'b0;
  always @(posedge clk) if (regs_abort && cmd_flush && !cmd_clear) flush_abort_seen <= 1'b1;

  // Abort pulses that land in a clear or report cycle
  bit late_abort_seen = 1'b0;
  always @(posedge clk)
    if (regs_abort && (cmd_clear || cmd_ev_error || cmd_ev_abort_done)) late_abort_seen <= 1'b1;

  // Slot use counters follow the releases
  int mon_use[4];

  always @(posedge clk) begin
    if (!sys_rst_n || cmd_clear) foreach (mon_use[i]) mon_use[i] = 0;
    else begin
      foreach (mon_use[i]) begin
        if (tok_act_use[i*3+:3] !== 3'(mon_use[i]))
          fail($sformatf(
               "slot %0d use %0d, releases give %0d", i, tok_act_use[i*3+:3], mon_use[i] % 8));
        if (opf_act_release[i] || dma_act_release[i]) mon_use[i] = (mon_use[i] + 1) % 8;
      end
    end
  end

  // Landed-row counts follow the row pulses and clear at the release
  int mon_rows[4];

  always @(posedge clk) begin
    if (!sys_rst_n || cmd_clear) foreach (mon_rows[i]) mon_rows[i] = 0;
    else begin
      foreach (mon_rows[i]) begin
        if (tok_act_rows[i*8+:8] !== 8'(mon_rows[i]))
          fail($sformatf("slot %0d landed rows %0d, pulses give %0d", i, tok_act_rows[i*8+:8],
                         mon_rows[i]));
        if (opf_act_release[i] || dma_act_release[i]) mon_rows[i] = 0;
        else if (dma_act_row[i]) mon_rows[i]++;
      end
    end
  end

  // Stored-row counts follow the post-processor's increments and clear at the release
  int mon_out[4];

  always @(posedge clk) begin
    if (!sys_rst_n || cmd_clear) foreach (mon_out[i]) mon_out[i] = 0;
    else begin
      foreach (mon_out[i]) begin
        if (tok_out_rows[i*8+:8] !== 8'(mon_out[i]))
          fail($sformatf("slot %0d stored rows %0d, increments give %0d", i, tok_out_rows[i*8+:8],
                         mon_out[i]));
        if (opf_act_release[i] || dma_act_release[i]) mon_out[i] = 0;
        else mon_out[i] += int'(post_act_rows[i*2+:2]);
      end
    end
  end

  // Reference state restarts with every clear
  always @(posedge clk) if (cmd_clear) ref_reset();

  // DMA read model

  logic [RCMD_W-1:0] rq[$];
  bit rd_busy = 1'b0;

  always @(posedge clk) begin
    dma_rd_ready <= (rnd(1, 100) <= ready_pct);
    if (cmd_rd_valid && dma_rd_ready && !cmd_flush) rq.push_back(cmd_rd_cmd);
    if (cmd_flush || cmd_clear) rq.delete();
  end

  function automatic logic [2:0] act_use(input int slot);
    return tok_act_use[slot*3+:3];
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rq.size() > 0 && !cmd_flush) begin
        automatic logic [RCMD_W-1:0] c = rq.pop_front();
        automatic logic [1:0] kind = c[RCMD_KIND_LSB+:RCMD_KIND_W];
        automatic int slot = c[RCMD_SLOT_LSB+:RCMD_SLOT_W];
        automatic int ticket = c[RCMD_TICKET_LSB+:RCMD_TICKET_W];
        automatic logic [7:0] fence = c[RCMD_FENCE_LSB+:RCMD_FENCE_W];
        automatic bit dropped = 1'b0;

        // Set a withheld descriptor aside
        if (kind == RCMD_DESC && desc_hold && c[RCMD_ADDR_LSB+:RCMD_ADDR_W] == desc_hold_addr) begin
          desc_held_cmd = c;
          desc_held = 1'b1;
          continue;
        end

        rd_busy = 1'b1;
        if (kind == RCMD_ACT || kind == RCMD_FCIN) begin
          while (!dropped) begin
            automatic logic [7:0] gap = 8'(stores_done_model) - fence;
            if (cmd_flush) dropped = 1'b1;
            else if (!gap[7] && act_use(slot) == 3'(ticket) && !tok_act_full[slot]) break;
            else @(posedge clk);
          end
        end else if (kind == RCMD_WGT) begin
          while (!dropped) begin
            if (cmd_flush) dropped = 1'b1;
            else if (!tok_wgt_full[slot[0]]) break;
            else @(posedge clk);
          end
        end
        if (!dropped) begin
          repeat (rnd(1, delay_max)) @(posedge clk);
          if (slow_drain) repeat (40) @(posedge clk);
          if (!cmd_flush && c[RCMD_ADDR_LSB+:RCMD_ADDR_W] == rd_err_addr) begin
            dma_rd_err     <= 1'b1;
            dma_rd_err_tag <= c[RCMD_TAG_LSB+:RCMD_TAG_W];
            @(posedge clk);
            dma_rd_err <= 1'b0;
          end else if (!cmd_flush) begin
            case (kind)
              RCMD_DESC: begin
                automatic logic [31:0] a = c[RCMD_ADDR_LSB+:RCMD_ADDR_W];
                for (int i = 0; i < 8; i++) dma_desc_data[32*i+:32] <= mem_read(a + 32'(4 * i));
                dma_desc_valid <= 1'b1;
                @(posedge clk);
                dma_desc_valid <= 1'b0;
              end
              RCMD_WGT: begin
                dma_wgt_fill[slot[0]] <= 1'b1;
                @(posedge clk);
                dma_wgt_fill[slot[0]] <= 1'b0;
              end
              default: begin
                // Land the input rows one by one before the fill
                if (kind == RCMD_ACT) begin
                  repeat (int'(c[RCMD_ROWS_LSB+:RCMD_ROWS_W])) begin
                    dma_act_row[slot] <= 1'b1;
                    @(posedge clk);
                    dma_act_row[slot] <= 1'b0;
                    if (rnd(1, 2) == 1) @(posedge clk);
                  end
                end
                dma_act_fill[slot] <= 1'b1;
                @(posedge clk);
                dma_act_fill[slot] <= 1'b0;
              end
            endcase
          end
        end
        rd_busy = 1'b0;
      end
    end
  end

  // The withheld descriptor waits, also through a flush, until the case lets it go. Its answer
  // then passes every read taken after it, which the read engine of the block, with in-order
  // responses, never does.
  logic [RCMD_W-1:0] desc_held_cmd;
  bit desc_held = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (desc_held && !desc_hold) begin
        automatic logic [31:0] a = desc_held_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W];
        repeat (rnd(1, delay_max)) @(posedge clk);
        if (!cmd_flush && a == rd_err_addr) begin
          dma_rd_err     <= 1'b1;
          dma_rd_err_tag <= desc_held_cmd[RCMD_TAG_LSB+:RCMD_TAG_W];
          @(posedge clk);
          dma_rd_err <= 1'b0;
        end else if (!cmd_flush) begin
          for (int i = 0; i < 8; i++) dma_desc_data[32*i+:32] <= mem_read(a + 32'(4 * i));
          dma_desc_valid <= 1'b1;
          @(posedge clk);
          dma_desc_valid <= 1'b0;
        end
        desc_held = 1'b0;
      end
    end
  end

  // DMA write model: stores in command order, status records on their own channel, and
  // one response per cycle in the order the two channels finish

  typedef struct {
    logic [3:0] tag;
    bit err;
    bit status;
  } wr_done_t;

  logic [WCMD_W-1:0] wq[$];
  logic [WCMD_W-1:0] sq[$];
  wr_done_t done_q[$];
  wr_done_t st_held[$];
  bit wr_busy = 1'b0;
  bit st_busy = 1'b0;

  always @(posedge clk) begin
    dma_wr_ready <= (rnd(1, 100) <= ready_pct);
    dma_st_ready <= (rnd(1, 100) <= ready_pct);
    if (cmd_wr_valid && dma_wr_ready && !cmd_flush) wq.push_back(cmd_wr_cmd);
    if (cmd_st_valid && dma_st_ready && !cmd_flush) sq.push_back(cmd_st_cmd);
    if (cmd_flush || cmd_clear) begin
      wq.delete();
      sq.delete();
    end
  end

  // Stores wait for their slot token
  initial begin
    forever begin
      @(posedge clk);
      if (wq.size() > 0 && !cmd_flush) begin
        automatic logic [WCMD_W-1:0] c = wq.pop_front();
        automatic int slot = c[WCMD_SLOT_LSB+:WCMD_SLOT_W];
        automatic int ticket = c[WCMD_TICKET_LSB+:WCMD_TICKET_W];
        automatic logic [31:0] a = c[WCMD_ADDR_LSB+:WCMD_ADDR_W];
        automatic bit dropped = 1'b0;
        wr_busy = 1'b1;
        while (!dropped) begin
          if (cmd_flush) dropped = 1'b1;
          else if (act_use(slot) == 3'(ticket) && tok_act_full[slot]) break;
          else @(posedge clk);
        end
        if (!dropped) begin
          repeat (rnd(1, delay_max)) @(posedge clk);
          dma_act_release[slot] <= 1'b1;
          @(posedge clk);
          dma_act_release[slot] <= 1'b0;
          repeat (rnd(1, delay_max)) @(posedge clk);
          if (slow_drain) repeat (40) @(posedge clk);
          repeat (response_lag) @(posedge clk);
          if (!cmd_flush) done_q.push_back('{c[WCMD_TAG_LSB+:WCMD_TAG_W], a == wr_err_addr, 1'b0});
        end
        wr_busy = 1'b0;
      end
    end
  end

  // Status records are written while stores wait
  initial begin
    forever begin
      @(posedge clk);
      if (sq.size() > 0 && !cmd_flush) begin
        automatic logic [WCMD_W-1:0] c = sq.pop_front();
        automatic logic [31:0] a = c[WCMD_ADDR_LSB+:WCMD_ADDR_W];
        st_busy = 1'b1;
        if (c[WCMD_KIND_LSB] != WCMD_STATUS) fail("status channel carries a store");
        for (int i = 0; i < 8; i++) mem[a+32'(4*i)] = c[WCMD_DATA_LSB+32*i+:32];
        repeat (rnd(1, delay_max)) @(posedge clk);
        if (slow_drain) repeat (40) @(posedge clk);
        repeat (response_lag) @(posedge clk);
        if (!cmd_flush) begin
          if (st_hold) st_held.push_back('{c[WCMD_TAG_LSB+:WCMD_TAG_W], a == wr_err_addr, 1'b1});
          else done_q.push_back('{c[WCMD_TAG_LSB+:WCMD_TAG_W], a == wr_err_addr, 1'b1});
        end
        st_busy = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    dma_wr_done <= 1'b0;
    dma_wr_done_err <= 1'b0;
    dma_wr_done_status <= 1'b0;
    if (cmd_clear) done_q.delete();
    else if (done_q.size() > 0 && !(wr_hold_at >= 0 && stores_done_total >= wr_hold_at)) begin
      automatic wr_done_t d = done_q.pop_front();
      dma_wr_done <= 1'b1;
      dma_wr_done_tag <= d.tag;
      dma_wr_done_err <= d.err;
      dma_wr_done_status <= d.status;
      if (!d.status) begin
        stores_done_model = (stores_done_model + 1) % 256;
        stores_done_total++;
      end
    end
  end

  // Write-channel order: a status record only after every store of its layer has its
  // response, records in layer order, and a job only after its last record's response
  int st_out[16];
  int st_last_tag = -1;
  int st_pending = 0;

  always @(posedge clk) begin
    if (!sys_rst_n || cmd_clear) begin
      foreach (st_out[i]) st_out[i] = 0;
      st_last_tag = -1;
      st_pending = 0;
    end else begin
      if (!cmd_busy && st_pending != 0)
        fail($sformatf("STATUS.BUSY low with %0d status records outstanding", st_pending));
      if (dma_wr_done && dma_wr_done_status) st_pending--;
      if (cmd_wr_valid && dma_wr_ready && !cmd_flush) st_out[cmd_wr_cmd[WCMD_TAG_LSB+:WCMD_TAG_W]]++;
      if (dma_wr_done && !dma_wr_done_status) st_out[dma_wr_done_tag]--;
      if (cmd_st_valid && dma_st_ready) begin
        automatic int tag = cmd_st_cmd[WCMD_TAG_LSB+:WCMD_TAG_W];
        if (st_out[tag] != 0)
          fail($sformatf("status record of tag %0d before %0d store responses", tag, st_out[tag]));
        if (st_last_tag >= 0 && ((tag - st_last_tag) & 15) > 7)
          fail($sformatf("status record of tag %0d after tag %0d", tag, st_last_tag));
        st_last_tag = tag;
        st_pending++;
      end
      if (cmd_ev_job_done && !$past(dma_wr_done && dma_wr_done_status && !dma_wr_done_err))
        fail("job done without a status record response");
    end
  end

  // Layer window: a descriptor, also one read ahead for a cascade, is read only while
  // fewer than 8 earlier layers since the last clear lack an OKAY record response.
  // A response counts only for reads in later cycles.
  int win_reads = 0;
  int win_answered = 0;
  int desc_seen = 0;

  always @(posedge clk) begin
    if (!sys_rst_n || cmd_clear) begin
      win_reads = 0;
      win_answered = 0;
    end else begin
      if (cmd_rd_valid && dma_rd_ready && cmd_rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W] == RCMD_DESC) begin
        if (win_reads - win_answered >= 8)
          fail($sformatf(
               "descriptor of tag %0d read while %0d earlier layers lack their record response",
               cmd_rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W],
               win_reads - win_answered
               ));
        win_reads++;
        desc_seen++;
      end
      if (dma_wr_done && dma_wr_done_status && !dma_wr_done_err) win_answered++;
    end
  end

  // Hand withheld record responses to the response queue, oldest first
  function automatic void release_records(input int count);
    for (int i = 0; i < count && st_held.size() > 0; i++) done_q.push_back(st_held.pop_front());
  endfunction

  always @(posedge clk) begin
    if (cmd_clear) begin
      stores_done_model = 0;
      stores_done_total = 0;
      seq_rd_floor = 0;
    end
    dma_idle <= (rq.size() == 0) && !rd_busy && (wq.size() == 0) && !wr_busy && (sq.size() == 0) &&
        !st_busy && (done_q.size() == 0) && (st_held.size() == 0) && !dma_hold_busy && !desc_held;
  end

  // Compute and post-processor model

  logic [CCMD_W-1:0] cq[$];
  bit cmp_busy = 1'b0;

  always @(posedge clk) begin
    opf_cmp_ready <= (rnd(1, 100) <= ready_pct);
    if (cmd_cmp_valid && opf_cmp_ready && !cmd_flush) cq.push_back(cmd_cmp_cmd);
    if (cmd_flush || cmd_clear) cq.delete();
    post_idle <= (cq.size() == 0) && !cmp_busy;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cq.size() > 0 && !cmd_flush) begin
        automatic logic [CCMD_W-1:0] c = cq.pop_front();
        automatic logic [LCTX_W-1:0] ctx = c[CCMD_CTX_LSB+:CCMD_CTX_W];
        automatic int tag = ctx[LCTX_TAG_LSB+:LCTX_TAG_W];
        automatic int in_slot = c[CCMD_IN_SLOT_LSB+:CCMD_IN_SLOT_W];
        automatic int in_ticket = c[CCMD_IN_TICKET_LSB+:CCMD_IN_TICKET_W];
        automatic int wslot = c[CCMD_WGT_SLOT_LSB];
        automatic int out_slot = c[CCMD_OUT_SLOT_LSB+:CCMD_OUT_SLOT_W];
        automatic int out_ticket = c[CCMD_OUT_TICKET_LSB+:CCMD_OUT_TICKET_W];
        automatic bit dropped = 1'b0;
        cmp_busy = 1'b1;
        opf_stat_tag <= 4'(tag);
        while (!dropped) begin
          automatic bit in_ok = act_use(in_slot) == 3'(in_ticket) && tok_act_full[in_slot];
          automatic bit w_ok = tok_wgt_full[wslot];
          automatic
          bit
          out_ok = !c[CCMD_OUT_FIRST_LSB] || (act_use(
              out_slot
          ) == 3'(out_ticket) && !tok_act_full[out_slot]);
          if (cmd_flush) dropped = 1'b1;
          else if (in_ok && w_ok && out_ok) break;
          else begin
            opf_stat_wait_dma <= 1'b1;
            @(posedge clk);
          end
        end
        opf_stat_wait_dma <= 1'b0;
        if (!dropped) begin
          automatic int nsteps = rnd(1, 3);
          for (int st = 0; st < nsteps; st++) begin
            automatic int len = rnd(2, 5);
            tenc_stat_tag   <= 4'(tag);
            tenc_stat_start <= 1'b1;
            tenc_stat_pairs <= NPU_PAIRS_W'($urandom);
            tenc_stat_step  <= 1'b1;
            @(posedge clk);
            tenc_stat_start <= 1'b0;
            repeat (len - 1) @(posedge clk);
            tenc_stat_step <= 1'b0;
          end
          repeat (rnd(
              0, 3
          )) begin
            tenc_stat_wait_drain <= 1'b1;
            post_stat_wait_slot  <= rnd(0, 1);
            @(posedge clk);
          end
          tenc_stat_wait_drain <= 1'b0;
          post_stat_wait_slot  <= 1'b0;
          // A fully connected pass streams its weights through both slots
          if (ctx[LCTX_OP_LSB+:LCTX_OP_W] == OP_FC) begin
            automatic
            int
            total = int'(ctx[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W]) *
                int'(ctx[LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W]);
            for (int seg = 0; seg < ceil_div(total, 2048) - 1 && !cmd_flush; seg++) begin
              while (!tok_wgt_full[wslot] && !cmd_flush) @(posedge clk);
              opf_wgt_release[wslot] <= 1'b1;
              @(posedge clk);
              opf_wgt_release[wslot] <= 1'b0;
              wslot ^= 1;
            end
            while (!tok_wgt_full[wslot] && !cmd_flush) @(posedge clk);
          end
          if (c[CCMD_WGT_RELEASE_LSB]) opf_wgt_release[wslot] <= 1'b1;
          if (c[CCMD_IN_RELEASE_LSB]) opf_act_release[in_slot] <= 1'b1;
          @(posedge clk);
          opf_wgt_release[wslot]   <= 1'b0;
          opf_act_release[in_slot] <= 1'b0;
          if (c[CCMD_OUT_LAST_LSB]) begin
            repeat (rnd(0, 3)) begin
              repeat (rnd(1, delay_max)) @(posedge clk);
              post_act_rows[out_slot*2+:2] <= 2'(rnd(1, 2));
              @(posedge clk);
              post_act_rows <= '0;
            end
            repeat (rnd(1, delay_max)) @(posedge clk);
            post_act_fill[out_slot] <= 1'b1;
            @(posedge clk);
            post_act_fill[out_slot] <= 1'b0;
          end
          if (c[CCMD_LAYER_LAST_LSB]) begin
            post_layer_done     <= 1'b1;
            post_layer_done_tag <= 4'(tag);
            @(posedge clk);
            post_layer_done <= 1'b0;
          end
        end
        cmp_busy = 1'b0;
      end
    end
  end

  // APB host

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'd0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    while (!pready) @(negedge clk);
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_data;
    bit err;
    apb_access(1'b1, addr, data, 4'hF, unused_data, err);
    if (err) fail($sformatf("pslverr on write to %h", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) fail($sformatf("pslverr on read of %h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== value)
      fail($sformatf("%s: read %h, expected %h", what, data & mask, value));
  endtask

  // Test helpers

  function automatic desc_t base_conv();
    desc_t d;
    d = '{default: 0};
    d.op = 0;
    d.kh = 3;
    d.kw = 3;
    d.pad_t = 1;
    d.pad_b = 1;
    d.pad_l = 1;
    d.pad_r = 1;
    d.in_w = 8;
    d.in_h = 8;
    d.in_c = 8;
    d.out_c = 16;
    d.tile_rows = 4;
    d.tile_groups = 1;
    d.in_a = 0;
    d.in_b = 1;
    d.in_dbl = 1;
    d.out_a = 2;
    d.out_b = 3;
    d.out_dbl = 1;
    d.in_addr = 32'h0001_0000;
    d.wgt_addr = 32'h0002_0000;
    d.out_addr = 32'h0003_0000;
    d.in_pitch = 8;
    d.out_pitch = 16;
    d.out_pix = 2;
    return d;
  endfunction

  // Build a 1x1 layer that reads the output of layer d
  function automatic desc_t pointwise_after(desc_t d);
    desc_t e;
    e = base_conv();
    e.kh = 1;
    e.kw = 1;
    e.pad_t = 0;
    e.pad_b = 0;
    e.pad_l = 0;
    e.pad_r = 0;
    e.in_c = 16;
    e.out_c = 8;
    e.tile_rows = 8;
    e.in_dbl = 0;
    e.out_dbl = 0;
    e.in_addr = d.out_addr;
    e.in_pitch = 16;
    e.out_pix = 1;
    return e;
  endfunction

  logic [31:0] job_base = 32'h0010_0000;

  // Push a job and return its record
  task automatic push_job(input desc_t layers[$], output job_t job);
    job_t j;
    void'(plan_job(job_base, layers, j));
    j.num = next_job_num;
    next_job_num = (next_job_num + 1) % 256;
    apb_write(REG_JOB_ADDR, job_base);
    apb_write(REG_JOB_PUSH, 32'(layers.size()));
    job_base += 32'h0000_1000;
    job = j;
  endtask

  task automatic wait_quiet(input string what);
    int n = 0;
    repeat (8) @(posedge clk);
    while ((cmd_busy || !dma_idle || !post_idle) && n < JOB_TIMEOUT) begin
      @(posedge clk);
      n++;
    end
    repeat (4) @(posedge clk);
    if (n >= JOB_TIMEOUT) begin
      fail($sformatf("%s: block still busy after %0d cycles", what, n));
      $display(
          "  fetch %0d seq %0d ctrl %0d entries %b ended %b seen %b rq %0d wq %0d cq %0d full %b wfull %b use %h",
          u_cmd.u_fetch.fetch_state, u_cmd.u_seq.seq_state, u_cmd.ctrl_state,
          u_cmd.u_stat.ent_valid, u_cmd.u_stat.ent_ended, u_cmd.u_stat.ent_end_seen, rq.size(),
          wq.size(), cq.size(), tok_act_full, tok_wgt_full, tok_act_use);
      if (rq.size() > 0) $display("  rq head %s", rcmd_text(rq[0]));
      $display("  busy rd %0d wr %0d cmp %0d stores %0d", rd_busy, wr_busy, cmp_busy,
               stores_done_model);
    end
  endtask

  task automatic check_streams(input string what);
    if (exp_rd.size() != 0) fail($sformatf("%s: %0d read commands missing", what, exp_rd.size()));
    if (exp_cmp.size() != 0)
      fail($sformatf("%s: %0d compute commands missing", what, exp_cmp.size()));
    if (exp_wr.size() != 0) fail($sformatf("%s: %0d store commands missing", what, exp_wr.size()));
    if (exp_desc_addr.size() != 0)
      fail($sformatf("%s: %0d descriptor fetches missing", what, exp_desc_addr.size()));
  endtask

  // Status record of a layer against the engine statistics
  task automatic check_status(input job_t job, input int layer, input bit written);
    logic [31:0] a = job.addr + 32'(64 * layer) + DESC_STAT_OFFSET;
    int tag = job.tags[layer];
    if (!written) begin
      if (mem_read(a) !== SENTINEL)
        fail($sformatf("layer %0d of job %0d got a status record", layer, job.num));
      return;
    end
    if (mem_read(a) !== 32'd0) fail($sformatf("layer %0d status code %h", layer, mem_read(a)));
    if (mem_read(a + 4) == 32'd0 || mem_read(a + 4) == SENTINEL)
      fail($sformatf("layer %0d total cycles %0d", layer, mem_read(a + 4)));
    if (mem_read(a + 8) != 32'(mon_stepping[tag]))
      fail($sformatf(
           "layer %0d stepping %0d, engines showed %0d", layer, mem_read(a + 8), mon_stepping[tag]
           ));
    if (mem_read(a + 12) != 32'(mon_dma_wait[tag]))
      fail($sformatf(
           "layer %0d DMA wait %0d, engines showed %0d", layer, mem_read(a + 12), mon_dma_wait[tag]
           ));
    if (mem_read(a + 16) != 32'(mon_post_wait[tag]))
      fail(
          $sformatf(
          "layer %0d post wait %0d, engines showed %0d", layer, mem_read(a + 16), mon_post_wait[tag]
          ));
    if (mem_read(a + 20) != 32'(mon_steps[tag]))
      fail($sformatf(
           "layer %0d steps %0d, engines showed %0d", layer, mem_read(a + 20), mon_steps[tag]));
    if ({mem_read(a + 28), mem_read(a + 24)} != 64'(mon_pairs[tag]))
      fail($sformatf(
           "layer %0d pairs %0d, engines showed %0d",
           layer,
           {
             mem_read(a + 28), mem_read(a + 24)
           },
           mon_pairs[tag]
           ));
  endtask

  // Error event of a failed job
  task automatic check_error(input job_t job, input int layer, input logic [7:0] code,
                             input int done0, input int err0, input string what);
    if (ev_job_done != done0) fail($sformatf("%s: failing job reported done", what));
    if (ev_error != err0 + 1) fail($sformatf("%s: error not reported", what));
    else if (last_err_code != code || last_err_layer != 8'(layer) || last_err_job != 8'(job.num))
      fail($sformatf(
           "%s: error code %h layer %0d job %0d, expected %h layer %0d job %0d",
           what,
           last_err_code,
           last_err_layer,
           last_err_job,
           code,
           layer,
           job.num
           ));
  endtask

  // Run a job to its end and check the outcome against the reference
  task automatic run_job(input desc_t layers[$], input string what);
    job_t job;
    int   done0 = ev_job_done;
    int   err0 = ev_error;
    push_job(layers, job);
    wait_quiet(what);
    check_streams(what);
    if (job.fail_layer < 0) begin
      if (ev_job_done != done0 + 1) fail($sformatf("%s: job done not reported", what));
      if (ev_error != err0) fail($sformatf("%s: unexpected error %h", what, last_err_code));
      for (int i = 0; i < job.count; i++) check_status(job, i, 1'b1);
    end else begin
      check_error(job, job.fail_layer, job.fail_code, done0, err0, what);
      for (int i = 0; i < job.count && i <= job.fail_layer; i++)
      check_status(job, i, i < job.fail_layer);
      expect_reg(REG_ERR_INFO, 32'hFFFF_FFFF, {
                 8'(job.num), 8'd0, 8'(job.fail_layer), 8'(job.fail_code)}, "ERR_INFO");
      apb_write(REG_IRQ_STATUS, 32'd1 << IRQ_ERROR_BIT);
    end
  endtask

  // A ten-tile layer as one job, then a 1x1 layer as the next job whose first load
  // overlaps only the first two stores, which have left the fence table by then. Store
  // responses stop after the first answered ones until that load has been taken.
  task automatic run_dropped_fence(input int answered, input string what);
    int done0 = ev_job_done;
    int err0 = ev_error;
    int waited = 0;
    int reads;
    desc_t d, e;
    desc_t layers[$];
    job_t first, second;
    d = base_conv();
    d.in_h = 40;
    d.out_addr = 32'h000E_0000;
    e = pointwise_after(d);
    e.in_a = 0;
    e.out_a = 1;
    e.out_addr = 32'h000F_0000;
    e.wgt_addr = 32'h0002_8000;

    // Run the first layer up to its held store
    wr_hold_at = stores_done_total + answered;
    layers.push_back(d);
    push_job(layers, first);
    while ((stores_done_total < wr_hold_at || exp_rd.size() != 0 || exp_wr.size() != 0) &&
           waited < JOB_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited == JOB_TIMEOUT) fail($sformatf("%s: first layer never reached the held store", what));

    // Let the second layer issue its weight load and its first input load
    repeat (20) @(posedge clk);
    layers.delete();
    layers.push_back(e);
    push_job(layers, second);
    reads = exp_rd.size();
    while (exp_rd.size() > reads - 2 && waited < JOB_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited == JOB_TIMEOUT) fail($sformatf("%s: first load never issued", what));
    repeat (20) @(posedge clk);
    wr_hold_at = -1;

    wait_quiet(what);
    check_streams(what);
    if (ev_job_done != done0 + 2) fail($sformatf("%s: jobs done not reported", what));
    if (ev_error != err0) fail($sformatf("%s: unexpected error %h", what, last_err_code));
    check_status(first, 0, 1'b1);
    check_status(second, 0, 1'b1);
  endtask

  // A read error on one layer: earlier layers finish, the failing one gets no status
  task automatic run_read_error(input desc_t layers[$], input logic [31:0] addr, input int layer,
                                input string what);
    job_t job;
    int   done0 = ev_job_done;
    int   err0 = ev_error;
    rd_err_addr = addr;
    push_job(layers, job);
    wait_quiet(what);
    rd_err_addr = 32'hFFFF_FFF0;
    check_error(job, layer, CODE_AXI_RD, done0, err0, what);
    for (int i = 0; i <= layer; i++) check_status(job, i, i < layer);
    apb_write(REG_IRQ_STATUS, 32'hF);
    ref_reset();
  endtask

  // One descriptor variant with the code the rules give and the code intended
  task automatic run_case(input desc_t d, input int intended, input string what);
    desc_t layers[$];
    desc_t p;
    derived_t pv;
    derived_t v = derive(d, 0);
    int code = ref_code(d, v, 1'b1, 1'b1, p, pv);
    if (code != intended)
      fail($sformatf("%s: rules give code %h, case meant %h", what, code, intended));
    layers.push_back(d);
    run_job(layers, what);
  endtask

  task automatic run_pair(input desc_t a, input desc_t b, input string what);
    desc_t layers[$];
    layers.push_back(a);
    layers.push_back(b);
    run_job(layers, what);
  endtask

  // Small 1x1 layer that stores its own output map
  function automatic desc_t small_layer(input int index);
    desc_t d;
    d = '{default: 0};
    d.kh = 1;
    d.kw = 1;
    d.in_w = 2;
    d.in_h = 2;
    d.in_c = 8;
    d.out_c = 8;
    d.tile_rows = 2;
    d.tile_groups = 1;
    d.in_a = 0;
    d.out_a = 1;
    d.in_addr = 32'h0001_0000;
    d.wgt_addr = 32'h0002_0000;
    d.out_addr = 32'h0011_0000 + 32'(256 * index);
    d.in_pitch = 2;
    d.out_pitch = 2;
    d.out_pix = 1;
    return d;
  endfunction

  // Layer of a cascade chain kept on chip, with slots 1 and 2 taking turns
  function automatic desc_t chain_layer(input int index, input int count);
    desc_t d = small_layer(index);
    d.cas_in = (index > 0);
    d.cas_out = (index < count - 1);
    d.in_a = (index == 0) ? 0 : ((index % 2 == 1) ? 1 : 2);
    d.out_a = (index % 2 == 0) ? 1 : 2;
    if (d.cas_in) d.in_pitch = 0;
    return d;
  endfunction

  task automatic wait_held(input int count, input string what);
    int waited = 0;
    while (st_held.size() < count && waited < JOB_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (st_held.size() < count)
      fail($sformatf("%s: %0d of %0d record responses withheld", what, st_held.size(), count));
  endtask

  // Check the block at rest at the window edge: the descriptors read, the withheld
  // records, and every command of the layers that ended and none of the later ones
  task automatic check_edge(input job_t job, input int reads0, input int reads, input int ended,
                            input int held, input string what);
    int last = job.count - 1;
    repeat (300) @(posedge clk);
    if (desc_seen - reads0 != reads)
      fail($sformatf("%s: %0d descriptors read at the window edge, expected %0d", what,
                     desc_seen - reads0, reads));
    if (st_held.size() != held)
      fail($sformatf("%s: %0d records outstanding, expected %0d", what, st_held.size(), held));
    if (exp_rd.size() != job.rd_mark[last] - job.rd_mark[ended-1] ||
        exp_cmp.size() != job.cmp_mark[last] - job.cmp_mark[ended-1] ||
        exp_wr.size() != job.wr_mark[last] - job.wr_mark[ended-1])
      fail($sformatf(
           "%s: %0d read, %0d compute and %0d store commands left, expected %0d, %0d and %0d",
           what,
           exp_rd.size(),
           exp_cmp.size(),
           exp_wr.size(),
           job.rd_mark[last] - job.rd_mark[ended-1],
           job.cmp_mark[last] - job.cmp_mark[ended-1],
           job.wr_mark[last] - job.wr_mark[ended-1]
           ));
  endtask

  // A job of more layers than the tag window with every record response withheld.
  // Eight descriptors are read, and the given number of their layers end before the
  // oldest record is answered. A CASOUT layer needs the next descriptor for its check, so
  // in a chain the eighth layer waits for the ninth read.
  task automatic run_window(input desc_t layers[$], input int ended, input string what);
    job_t job;
    int done0 = ev_job_done;
    int err0 = ev_error;
    int reads0 = desc_seen;
    int waited = 0;
    st_hold = 1'b1;
    push_job(layers, job);
    wait_held(ended, what);
    check_edge(job, reads0, 8, ended, ended, what);

    // Answer the oldest record, which lets one more descriptor in
    release_records(1);
    while (desc_seen - reads0 < 9 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (desc_seen - reads0 < 9) fail($sformatf("%s: no descriptor read after the response", what));
    wait_held(ended, what);
    check_edge(job, reads0, 9, ended + 1, ended, what);

    // Answer the rest and let the job run out
    st_hold = 1'b0;
    release_records(st_held.size());
    wait_quiet(what);
    check_streams(what);
    if (ev_job_done != done0 + 1) fail($sformatf("%s: job done not reported", what));
    if (ev_error != err0) fail($sformatf("%s: unexpected error %h", what, last_err_code));
    for (int i = 0; i < job.count; i++) check_status(job, i, 1'b1);
  endtask

  // An error response to the oldest of 8 outstanding records
  task automatic run_window_error(input desc_t layers[$], input string what);
    job_t job;
    int done0 = ev_job_done;
    int err0 = ev_error;
    int reads0 = desc_seen;
    st_hold = 1'b1;
    wr_err_addr = job_base + DESC_STAT_OFFSET;
    push_job(layers, job);
    wait_held(8, what);
    check_edge(job, reads0, 8, 8, 8, what);

    // Fail the oldest record while the 7 later ones wait
    release_records(1);
    repeat (300) @(posedge clk);
    if (desc_seen - reads0 != 8) fail($sformatf("%s: descriptor read after the error", what));
    if (ev_error != err0) fail($sformatf("%s: drain ended with records outstanding", what));
    expect_reg(REG_STATUS, 32'h0000_0002, 32'h0000_0002, "STATUS.DRAIN with records outstanding");

    // Answer the later records
    st_hold = 1'b0;
    release_records(st_held.size());
    wait_quiet(what);
    wr_err_addr = 32'hFFFF_FFF0;
    if (desc_seen - reads0 != 8)
      fail($sformatf("%s: %0d descriptors read, expected 8", what, desc_seen - reads0));
    check_error(job, 0, CODE_AXI_WR, done0, err0, what);
    for (int i = 1; i < job.count; i++) check_status(job, i, i < 8);
    expect_reg(REG_ERR_INFO, 32'hFFFF_FFFF, {8'(job.num), 16'd0, CODE_AXI_WR}, "ERR_INFO");
    apb_write(REG_IRQ_STATUS, 32'hF);
    ref_reset();
  endtask

  // An abort while the fetch waits for room in the window
  task automatic run_window_abort(input desc_t layers[$], input string what);
    job_t job;
    int done0 = ev_job_done;
    int err0 = ev_error;
    int aborts = ev_abort;
    int reads0 = desc_seen;
    st_hold = 1'b1;
    push_job(layers, job);
    wait_held(8, what);
    check_edge(job, reads0, 8, 8, 8, what);

    // Abort, then answer the outstanding records during the flush
    apb_write(REG_CTRL, 32'h0000_0103);
    while (!cmd_flush) @(posedge clk);
    repeat (100) @(posedge clk);
    if (ev_abort != aborts) fail($sformatf("%s: abort ended with records outstanding", what));
    st_hold = 1'b0;
    release_records(st_held.size());
    wait_quiet(what);
    if (ev_abort != aborts + 1) fail($sformatf("%s: abort done not reported", what));
    if (ev_job_done != done0) fail($sformatf("%s: aborted job reported done", what));
    if (ev_error != err0) fail($sformatf("%s: unexpected error %h", what, last_err_code));
    apb_write(REG_IRQ_STATUS, 32'hF);
    ref_reset();
  endtask

  // Cascaded map release

  // The flag of a released map must be clear this many cycles after the later of the
  // producer's post_layer_done and the rise of cmd_draining. The block takes
  // post_layer_done through a register, so the layer ends a cycle later, and cmd_draining
  // rises as the error is recorded. The rule adds one cycle, and the bound leaves two more
  // as margin. After an abort the same bound counts from the rise of cmd_flush_dma, which
  // rises with the flush that drops the hold. The slot can then fall a cycle later at most,
  // because the hold is a register, so the bound leaves three cycles of margin there.
  localparam int HOLD_BOUND = 4;

  // Follow the producer's output slot up to the drain's clear. The map is released at the
  // later of the producer's end and the recorded error, with kept at the consumer's end (its
  // post_layer_done and last store response), or with at_flush at the rise of the flush of an
  // abort. The slot must be in use before the release and clear from the bound on.
  task automatic watch_hold(input int slot, input int producer, input int consumer,
                            input bit kept, input bit at_flush, input string what);
    int producer_end = -1;
    int consumer_end = -1;
    int error_at = -1;
    int flush_at = -1;
    int release_at = -1;
    int fell = -1;
    int late_from = -1;
    int late_to = -1;
    int waited = 0;
    int consumer_stores = 0;
    bit consumer_done = 1'b0;
    bit gap = 1'b0;
    string point;

    while (!cmd_clear && waited < JOB_TIMEOUT) begin
      @(posedge clk);
      waited++;

      // Mark the ends, the error and the flush
      if (post_layer_done && post_layer_done_tag == 4'(producer) && producer_end < 0) begin
        producer_end = cycle;
        if (!cmd_act_slot_use[slot])
          fail($sformatf("%s: slot %0d not in use as its producer ends", what, slot));
      end
      if (cmd_wr_valid && dma_wr_ready && !cmd_flush &&
          cmd_wr_cmd[WCMD_TAG_LSB+:WCMD_TAG_W] == 4'(consumer))
        consumer_stores++;
      if (dma_wr_done && !dma_wr_done_status && dma_wr_done_tag == 4'(consumer)) consumer_stores--;
      if (post_layer_done && post_layer_done_tag == 4'(consumer)) consumer_done = 1'b1;
      if (consumer_done && consumer_stores == 0 && consumer_end < 0) consumer_end = cycle;
      if (cmd_draining && error_at < 0) error_at = cycle;
      if (cmd_flush && flush_at < 0) begin
        flush_at = cycle;
        if (at_flush && producer_end < 0)
          fail($sformatf("%s: flush began before the producer's end", what));
      end

      // Find the release
      if (producer_end >= 0 && release_at < 0) begin
        if (at_flush) begin
          if (flush_at >= 0) release_at = flush_at;
        end else if (kept) begin
          if (consumer_end >= 0) release_at = consumer_end;
        end else if (error_at >= 0) begin
          release_at = (error_at > producer_end) ? error_at : producer_end;
        end
      end

      // Check the flag
      if (producer_end >= 0 && (release_at < 0 || cycle < release_at) &&
          !cmd_act_slot_use[slot] && !gap) begin
        gap = 1'b1;
        fail($sformatf("%s: slot %0d clear %0d cycles after the producer's end, before its release",
                       what, slot, cycle - producer_end));
      end
      if (release_at >= 0 && cycle >= release_at) begin
        if (!cmd_act_slot_use[slot] && fell < 0) fell = cycle;
        if (cmd_act_slot_use[slot] && cycle >= release_at + HOLD_BOUND) begin
          if (late_from < 0) late_from = cycle;
          late_to = cycle;
        end
      end
    end

    // Report the release
    point = "later of the producer's end and the recorded error";
    if (at_flush) point = "rise of cmd_flush_dma";
    else if (kept) point = "consumer's end";
    if (waited >= JOB_TIMEOUT) fail($sformatf("%s: no clear after %0d cycles", what, waited));
    else if (producer_end < 0) fail($sformatf("%s: producer of tag %0d never ended", what, producer));
    else if (release_at < 0 && at_flush) fail($sformatf("%s: clear without a flush", what));
    else if (release_at < 0 && kept) fail($sformatf("%s: consumer never ended", what));
    else if (release_at < 0) fail($sformatf("%s: no error recorded", what));
    else if (late_from >= 0) begin
      fail($sformatf(
           "%s: slot %0d in use from cycle %0d to %0d, up to %0d cycles after the %s (cycle %0d), bound %0d",
           what,
           slot,
           late_from,
           late_to,
           late_to - release_at,
           point,
           release_at,
           HOLD_BOUND
           ));
    end else begin
      $display("[%0d]   slot %0d fell %0d cycles after the producer's end, %0d after the %s",
               cycle, slot, fell - producer_end, fell - release_at, point);
    end
  endtask

  // Error report of a failed job
  task automatic check_report(input job_t job, input int layer, input logic [7:0] code,
                              input int done0, input int err0, input logic [31:0] jobs_done0,
                              input string what);
    check_error(job, layer, code, done0, err0, what);
    expect_reg(REG_ERR_INFO, 32'hFFFF_FFFF, {8'(job.num), 8'd0, 8'(layer), code}, "ERR_INFO");
    expect_reg(REG_IRQ_STATUS, 32'd1 << IRQ_ERROR_BIT, 32'd1 << IRQ_ERROR_BIT, "IRQ_STATUS.ERROR");
    expect_reg(REG_JOBS_DONE, 32'hFFFF_FFFF, jobs_done0, "JOBS_DONE");

    // A record that got the error response holds whatever the memory kept
    for (int i = 0; i < job.count; i++)
    if (!(i == layer && code == CODE_AXI_WR)) check_status(job, i, i < layer);
    apb_write(REG_IRQ_STATUS, 32'hF);
  endtask

  // Cascade job with slow write responses
  task automatic run_hold(input desc_t layers[$], input int layer, input logic [7:0] code,
                          input bit kept, input string what);
    job_t job;
    int producer = ref_tag;
    int done0 = ev_job_done;
    int err0 = ev_error;
    logic [31:0] jobs_done0;
    apb_read(REG_JOBS_DONE, jobs_done0);
    response_lag = 200;
    fork
      watch_hold(layers[0].out_a, producer, (producer + 1) % 16, kept, 1'b0, what);
      begin
        push_job(layers, job);
        if (job.fail_layer >= 0 && (job.fail_layer != layer || job.fail_code != code))
          fail($sformatf("%s: rules give code %h on layer %0d, case meant %h on layer %0d", what,
                         job.fail_code, job.fail_layer, code, layer));
        wait_quiet(what);
      end
    join
    response_lag = 0;
    check_report(job, layer, code, done0, err0, jobs_done0, what);
  endtask

  // Release the withheld descriptor
  task automatic let_go(input string what);
    if (!desc_held) fail($sformatf("%s: no read of the descriptor at %h withheld", what,
                                   desc_hold_addr));
    desc_hold = 1'b0;
  endtask

  // Cascade job aborted after the producer's end while the consumer waits for its read
  // ahead, with slow write responses
  task automatic run_hold_abort(input desc_t layers[$], input string what);
    job_t job;
    int producer = ref_tag;
    int done0 = ev_job_done;
    int err0 = ev_error;
    int aborts = ev_abort;
    int waited = 0;
    logic [31:0] jobs_done0, err_info0;
    apb_read(REG_JOBS_DONE, jobs_done0);
    apb_read(REG_ERR_INFO, err_info0);
    desc_hold_addr = job_base + 32'd128;
    desc_hold = 1'b1;
    response_lag = 200;
    fork
      watch_hold(layers[0].out_a, producer, (producer + 1) % 16, 1'b0, 1'b1, what);
      begin
        push_job(layers, job);

        // Abort once the producer's record is addressed, so that it must be written
        while (mem_read(job.addr + DESC_STAT_OFFSET) === SENTINEL && waited < JOB_TIMEOUT) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= JOB_TIMEOUT) fail($sformatf("%s: producer's record never addressed", what));
        if (!desc_held) fail($sformatf("%s: consumer not waiting at the abort", what));
        apb_write(REG_CTRL, 32'h0000_0103);

        // Keep the flush open well past the bound
        while (!cmd_flush) @(posedge clk);
        repeat (200) @(posedge clk);
        let_go(what);
        wait_quiet(what);
      end
    join
    response_lag = 0;
    desc_hold_addr = 32'hFFFF_FFF0;

    // Check the report and the records
    if (ev_abort != aborts + 1) fail($sformatf("%s: abort done not reported", what));
    if (ev_job_done != done0) fail($sformatf("%s: aborted job reported done", what));
    if (ev_error != err0) fail($sformatf("%s: unexpected error %h", what, last_err_code));
    expect_reg(REG_IRQ_STATUS, 32'hF, 32'd1 << IRQ_ABORT_DONE_BIT, "IRQ_STATUS after the abort");
    expect_reg(REG_ERR_INFO, 32'hFFFF_FFFF, err_info0, "ERR_INFO after the abort");
    expect_reg(REG_JOBS_DONE, 32'hFFFF_FFFF, jobs_done0, "JOBS_DONE after the abort");
    for (int i = 0; i < job.count; i++) check_status(job, i, i == 0);
    apb_write(REG_IRQ_STATUS, 32'hF);
    ref_reset();
  endtask

  // Tests

  initial begin
    logic [31:0] data;
    bit err;
    desc_t d, e;
    desc_t layers[$];
    job_t  job;
    int    producer;

    ref_reset();
    foreach (mon_steps[i]) stat_clear(i);

    // Access held across the reset release
    $display("[%0d] reset and APB access during reset", cycle);
    fork
      begin
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      apb_access(1'b0, REG_ID, 32'd0, 4'd0, data, err);
    join
    if (data !== REG_ID_VALUE || err) fail($sformatf("ID read across reset gave %h", data));

    expect_reg(REG_VERSION, 32'hFFFF_FFFF, REG_VERSION_VALUE, "VERSION");
    expect_reg(REG_CTRL, 32'hFFFF_FFFF, 32'h0000_0100, "CTRL reset value");
    expect_reg(REG_CONST_TERMS, 32'hFFFF_FFFF, 32'h0000_0804, "CONST_TERMS");
    expect_reg(REG_CONST_SIZE, 32'hFFFF_FFFF, 32'h2030_0400, "CONST_SIZE");
    expect_reg(REG_CONST_ARRAY, 32'hFFFF_FFFF, 32'h2448_1088, "CONST_ARRAY");
    apb_access(1'b0, 12'h040, 32'd0, 4'd0, data, err);
    if (!err) fail("unmapped read without pslverr");
    apb_access(1'b1, 12'h02C, 32'd0, 4'hF, data, err);
    if (!err) fail("unmapped write without pslverr");
    apb_write(REG_JOB_ADDR, 32'h1234_56FF);
    expect_reg(REG_JOB_ADDR, 32'hFFFF_FFFF, 32'h1234_56C0, "JOB_ADDR low bits");
    apb_write(REG_IRQ_ENABLE, 32'hF);
    apb_write(REG_CTRL, 32'h0000_0101);

    // Two-tile conv with double buffering, then a pooled 1x1 layer on its output
    $display("[%0d] two-tile double-buffered conv and pooled 1x1 layer", cycle);
    d = base_conv();
    e = pointwise_after(d);
    e.pool = 1;
    e.in_a = 0;
    e.out_a = 1;
    e.out_addr = 32'h0004_0000;
    e.out_pitch = 4;
    e.wgt_addr = 32'h0002_8000;
    run_pair(d, e, "conv pair");

    // Fully connected layer whose weights span five segments
    $display("[%0d] fully connected layer with streamed weights", cycle);
    d = '{default: 0};
    d.op = 2;
    d.kh = 1;
    d.kw = 1;
    d.in_w = 1;
    d.in_h = 1;
    d.in_c = 2048;
    d.out_c = 16;
    d.wgt16 = 1;
    d.in_a = 2;
    d.out_a = 3;
    d.in_addr = 32'h0005_0000;
    d.wgt_addr = 32'h0006_0000;
    d.out_addr = 32'h0007_0000;
    d.in_pitch = 256;
    d.out_pitch = 2;
    d.out_pix = 2;
    run_case(d, CODE_OK, "fc streamed");

    // Cascade pair kept on chip
    $display("[%0d] cascaded conv pair", cycle);
    d = base_conv();
    d.in_dbl = 0;
    d.out_dbl = 0;
    d.tile_rows = 8;
    d.cas_out = 1;
    d.out_a = 2;
    e = base_conv();
    e.in_dbl = 0;
    e.out_dbl = 0;
    e.cas_in = 1;
    e.in_a = 2;
    e.in_c = 16;
    e.out_c = 8;
    e.out_a = 3;
    e.tile_rows = 8;
    e.s2 = 1;
    e.in_pitch = 0;
    e.out_pitch = 8;
    e.out_pix = 1;
    e.out_addr = 32'h0008_0000;
    run_pair(d, e, "cascade pair");

    // Loads behind stores that have left the fence table. They run before any clear,
    // because the completed-store count starts from its reset value only until then.
    $display("[%0d] load behind stores that have left the fence table", cycle);
    run_dropped_fence(2, "load behind answered dropped stores");
    run_dropped_fence(1, "load behind a pending dropped store");

    // Bad second descriptor
    $display("[%0d] bad second descriptor", cycle);
    d = base_conv();
    e = base_conv();
    e.kh = 0;
    e.in_addr = d.out_addr;
    e.out_addr = 32'h0009_0000;
    run_pair(d, e, "bad second descriptor");

    // Push refusal while ERROR is pending
    $display("[%0d] push refusal while ERROR is pending", cycle);
    d = base_conv();
    d.kw = 0;
    layers.delete();
    layers.push_back(d);
    void'(plan_job(job_base, layers, job));
    next_job_num++;
    apb_write(REG_JOB_ADDR, job_base);
    apb_write(REG_JOB_PUSH, 32'd1);
    wait_quiet("pending error");
    expect_reg(REG_STATUS, 32'h0000_0006, 32'h0000_0004, "STATUS.PUSH_BLOCKED with ERROR set");
    begin
      automatic int refused = ev_push_err;
      apb_write(REG_JOB_PUSH, 32'd1);
      repeat (4) @(posedge clk);
      if (ev_push_err != refused + 1) fail("push accepted while ERROR pending");
    end
    apb_write(REG_IRQ_STATUS, 32'hF);
    expect_reg(REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after W1C");
    ref_reset();

    // Queue full and abort while idle with queued jobs
    $display("[%0d] queue full and abort of queued jobs", cycle);
    apb_write(REG_CTRL, 32'h0000_0100);
    begin
      automatic int refused = ev_push_err;
      automatic int aborts = ev_abort;
      for (int i = 0; i < 5; i++) begin
        apb_write(REG_JOB_ADDR, job_base);
        apb_write(REG_JOB_PUSH, 32'd1);
      end
      repeat (4) @(posedge clk);
      if (ev_push_err != refused + 1)
        fail($sformatf("%0d pushes refused of 5, expected 1", ev_push_err - refused));
      expect_reg(REG_STATUS, 32'h0000_0071, 32'h0000_0041, "STATUS with four queued jobs");
      apb_write(REG_JOB_PUSH, 32'd0);
      repeat (4) @(posedge clk);
      if (ev_push_err != refused + 2) fail("zero layer count not refused");
      apb_write(REG_CTRL, 32'h0000_0102);
      wait_quiet("abort of queued jobs");
      if (ev_abort != aborts + 1) fail("abort done not reported");
      expect_reg(REG_STATUS, 32'h0000_0077, 32'h0000_0004, "STATUS after abort");
      apb_write(REG_IRQ_STATUS, 32'hF);
      next_job_num = (next_job_num + 4) % 256;
    end
    ref_reset();
    apb_write(REG_CTRL, 32'h0000_0101);

    // Abort with outstanding commands, push refused during the drain
    $display("[%0d] abort with outstanding commands", cycle);
    begin
      automatic int aborts = ev_abort;
      automatic int refused = ev_push_err;
      int cmp0;
      d = base_conv();
      d.in_h = 64;
      d.in_pitch = 8;
      d.out_addr = 32'h000A_0000;
      layers.delete();
      layers.push_back(d);
      cmp0 = cmp_seen;
      push_job(layers, job);
      while (cmp_seen < cmp0 + 3) @(posedge clk);
      slow_drain = 1'b1;
      apb_write(REG_CTRL, 32'h0000_0103);
      while (!cmd_flush) @(posedge clk);
      apb_write(REG_JOB_PUSH, 32'd1);
      wait_quiet("abort");
      slow_drain = 1'b0;
      if (ev_abort != aborts + 1) fail("abort done not reported");
      if (ev_push_err != refused + 1) fail("push during the drain not refused");
      apb_write(REG_IRQ_STATUS, 32'hF);
    end
    ref_reset();
    d = base_conv();
    e = pointwise_after(d);
    e.in_a = 3;
    e.out_a = 0;
    e.out_addr = 32'h000B_0000;
    e.out_pitch = 8;
    run_pair(d, e, "fresh job after abort");

    // Descriptor check codes
    $display("[%0d] descriptor check codes", cycle);
    d = base_conv();
    d.op = 3;
    run_case(d, CODE_BAD_OP, "op 3");
    d = '{default: 0};
    d.op = 2;
    d.kh = 1;
    d.kw = 1;
    d.in_w = 1;
    d.in_h = 1;
    d.in_c = 64;
    d.out_c = 8;
    d.in_a = 0;
    d.out_a = 1;
    d.in_addr = 32'h0005_0000;
    d.wgt_addr = 32'h0006_0000;
    d.out_addr = 32'h0007_0000;
    d.in_pitch = 8;
    d.out_pitch = 1;
    d.out_pix = 1;
    e = d;
    e.pool = 1;
    run_case(e, CODE_BAD_OP, "fc with pool");
    e = d;
    e.kh = 2;
    run_case(e, CODE_BAD_KERNEL, "fc with KH 2");
    e = d;
    e.pad_l = 1;
    run_case(e, CODE_BAD_KERNEL, "fc with padding");
    e = d;
    e.s2 = 1;
    run_case(e, CODE_BAD_KERNEL, "fc with stride 2");
    e = d;
    e.in_w = 2;
    e.in_pitch = 16;
    run_case(e, CODE_BAD_SHAPE, "fc with IN_W 2");
    e = d;
    e.in_c = 12288;
    e.in_pitch = 1536;
    run_case(e, CODE_OK, "fc input at its limit");
    e.in_c = 12296;
    e.in_pitch = 1537;
    run_case(e, CODE_BAD_TILE, "fc input past its limit");
    e = d;
    e.out_c = 1544;
    e.out_pitch = 193;
    e.out_pix = 193;
    run_case(e, CODE_BAD_TILE, "fc output past its limit");

    d = base_conv();
    e = d;
    e.kw = 0;
    run_case(e, CODE_BAD_KERNEL, "KW 0");
    e = d;
    e.out_c = 0;
    run_case(e, CODE_BAD_SHAPE, "OUT_C 0");
    e = d;
    e.pad_l = 0;
    e.pad_r = 0;
    e.in_w = 3;
    e.in_pitch = 3;
    e.out_pitch = 2;
    run_case(e, CODE_OK, "width equal to the kernel");
    e.in_w = 2;
    e.in_pitch = 2;
    run_case(e, CODE_BAD_SHAPE, "width below the kernel");
    e = d;
    e.op = 1;
    run_case(e, CODE_BAD_SHAPE, "depthwise with IN_C != OUT_C");
    e = d;
    e.in_pitch = 7;
    run_case(e, CODE_BAD_SHAPE, "input pitch one word short");
    e = d;
    e.out_pix = 1;
    e.out_pitch = 8;
    run_case(e, CODE_BAD_SHAPE, "OUT_PIX below OUT_WPP");
    e = d;
    e.out_pitch = 15;
    run_case(e, CODE_BAD_SHAPE, "output pitch one word short");
    e = d;
    e.pool = 1;
    e.in_w = 1;
    e.pad_l = 0;
    e.pad_r = 0;
    e.kw = 1;
    e.in_pitch = 1;
    run_case(e, CODE_BAD_SHAPE, "pooled width of 0");

    e = d;
    e.tile_rows = 0;
    run_case(e, CODE_BAD_TILE, "TILE_ROWS 0");
    e = d;
    e.tile_rows = 3;
    run_case(e, CODE_BAD_TILE, "odd TILE_ROWS");
    e = d;
    e.tile_groups = 0;
    run_case(e, CODE_BAD_TILE, "TILE_GROUPS 0");
    // Input tile of 4 rows x 48 words is exactly a slot
    e = d;
    e.kh = 1;
    e.kw = 1;
    e.pad_t = 0;
    e.pad_b = 0;
    e.pad_l = 0;
    e.pad_r = 0;
    e.in_c = 384;
    e.in_pitch = 384;
    e.out_c = 8;
    e.out_pitch = 8;
    e.out_pix = 1;
    run_case(e, CODE_OK, "input tile of 192 words");
    e.in_c = 392;
    e.in_pitch = 392;
    run_case(e, CODE_BAD_TILE, "input tile over a slot");
    // Output tile of 4 rows x 48 words is exactly a slot
    e = d;
    e.out_c = 384;
    e.out_pix = 48;
    e.out_pitch = 384;
    e.tile_groups = 4;
    run_case(e, CODE_OK, "output tile of 192 words");
    e.out_c = 392;
    e.out_pix = 49;
    e.out_pitch = 392;
    run_case(e, CODE_BAD_TILE, "output tile over a slot");

    e = d;
    e.out_a = 0;
    run_case(e, CODE_SLOT_CLASH, "IN_A equal to OUT_A");
    e = d;
    e.out_b = 2;
    run_case(e, CODE_SLOT_CLASH, "OUT_A equal to OUT_B");
    e = d;
    e.in_dbl = 0;
    e.in_b = 2;
    run_case(e, CODE_OK, "unused IN_B equal to OUT_A");

    e = d;
    e.out_addr = d.in_addr + 8 * 8 * 8;
    run_case(e, CODE_OK, "output right after the input");
    e.out_addr = d.in_addr + 8 * 8 * 8 - 8;
    run_case(e, CODE_OVERLAP, "output one word into the input");

    e = d;
    e.cas_in = 1;
    e.in_dbl = 0;
    run_case(e, CODE_CASCADE, "CAS_IN on the first layer");
    e = d;
    e.cas_out = 1;
    e.out_dbl = 0;
    run_case(e, CODE_CASCADE, "CAS_OUT on the last layer");
    e = d;
    e.in_addr = 32'h0001_0004;
    run_case(e, CODE_ALIGN, "misaligned input address");
    e = d;
    e.wgt_addr = 32'h0002_0004;
    run_case(e, CODE_ALIGN, "misaligned weight address");

    // 13 groups of 152 words fit a weight slot, 14 do not
    e = d;
    e.in_c = 16;
    e.in_pitch = 16;
    e.out_c = 112;
    e.out_pix = 14;
    e.out_pitch = 112;
    e.tile_rows = 2;
    e.tile_groups = 13;
    run_case(e, CODE_OK, "weight tile of 1976 words");
    e.tile_groups = 14;
    run_case(e, CODE_WGT_FIT, "weight tile of 2128 words");

    // Cascade pairs
    d = base_conv();
    d.in_dbl = 0;
    d.out_dbl = 0;
    d.tile_rows = 8;
    d.cas_out = 1;
    e = base_conv();
    e.in_dbl = 0;
    e.out_dbl = 0;
    e.in_a = 2;
    e.in_c = 16;
    e.out_c = 8;
    e.out_a = 3;
    e.tile_rows = 8;
    e.in_pitch = 0;
    e.out_pitch = 8;
    e.out_pix = 1;
    e.out_addr = 32'h0008_0000;
    run_pair(d, e, "next layer lacks CAS_IN");
    e.cas_in = 1;
    e.tile_rows = 6;
    run_pair(d, e, "cascade consumer with two row tiles");
    e.tile_rows = 8;
    e.in_c = 8;
    run_pair(d, e, "cascade channel mismatch");
    e.in_c = 16;
    e.in_a = 1;
    run_pair(d, e, "cascade slot mismatch");
    d.out_dbl = 1;
    e.in_a = 2;
    run_pair(d, e, "CAS_OUT with OUT_DBL");

    // Write error on a store
    $display("[%0d] write error on a store", cycle);
    d = base_conv();
    d.out_addr = 32'h000C_0000;
    wr_err_addr = 32'h000C_0000;
    layers.delete();
    layers.push_back(d);
    begin
      automatic int err0 = ev_error;
      push_job(layers, job);
      wait_quiet("store write error");
      if (ev_error != err0 + 1) fail("write error not reported");
      else if (last_err_code != CODE_AXI_WR || last_err_layer != 8'd0 || last_err_job != 8'(job.num))
        fail($sformatf(
             "write error reported as code %h layer %0d job %0d",
             last_err_code,
             last_err_layer,
             last_err_job
             ));
      check_status(job, 0, 1'b0);
      apb_write(REG_IRQ_STATUS, 32'hF);
    end
    wr_err_addr = 32'hFFFF_FFF0;
    ref_reset();

    // Abort written while an error drain flushes
    $display("[%0d] abort during an error flush", cycle);
    d = base_conv();
    d.in_h = 64;
    d.out_addr = 32'h000D_0000;
    layers.delete();
    layers.push_back(d);
    begin
      automatic int aborts = ev_abort;
      flush_abort_seen = 1'b0;

      // Fail the weight read and keep the DMA busy so the flush outlasts the APB write
      rd_err_addr = d.wgt_addr;
      push_job(layers, job);
      while (!cmd_draining) @(posedge clk);
      dma_hold_busy = 1'b1;
      while (!cmd_flush) @(posedge clk);
      apb_write(REG_CTRL, 32'h0000_0103);
      repeat (8) @(posedge clk);
      dma_hold_busy = 1'b0;
      if (!flush_abort_seen) fail("abort write missed the error flush");
      wait_quiet("abort during an error flush");
      rd_err_addr = 32'hFFFF_FFF0;
      if (ev_abort != aborts + 1) fail("abort during an error flush not reported as abort done");
      apb_write(REG_IRQ_STATUS, 32'hF);
    end
    ref_reset();

    // Second abort written as the first one clears or reports
    $display("[%0d] abort during the clear of an earlier abort", cycle);
    begin
      automatic int hits = 0;
      for (int offset = 0; offset < 12; offset++) begin
        automatic int aborts = ev_abort;
        late_abort_seen = 1'b0;
        apb_write(REG_CTRL, 32'h0000_0103);
        repeat (offset) @(posedge clk);
        apb_write(REG_CTRL, 32'h0000_0103);
        wait_quiet("second abort");

        // An abort that lands after the flush must get its own report
        if (late_abort_seen) begin
          hits++;
          if (ev_abort != aborts + 2)
            fail($sformatf("abort %0d cycles after another, in its clear or report, was lost",
                           offset));
        end
        apb_write(REG_IRQ_STATUS, 32'hF);
      end
      $display("[%0d]   %0d of 12 second aborts landed in a clear or report cycle", cycle, hits);
      if (hits == 0) fail("no second abort landed in a clear or report cycle");
    end

    // Read error on the second layer's weights while the first layer still runs
    $display("[%0d] read error on the next layer's weights", cycle);
    d = base_conv();
    e = pointwise_after(d);
    e.in_a = 3;
    e.out_a = 0;
    e.wgt_addr = 32'h0002_8000;
    e.out_addr = 32'h000B_0000;
    e.out_pitch = 8;
    layers.delete();
    layers.push_back(d);
    layers.push_back(e);
    run_read_error(layers, e.wgt_addr, 1, "weight read error");

    // Read error on a descriptor fetched ahead for a cascade
    $display("[%0d] read error on a look-ahead descriptor", cycle);
    d = base_conv();
    d.in_dbl = 0;
    d.out_dbl = 0;
    d.tile_rows = 8;
    d.cas_out = 1;
    e = base_conv();
    e.in_dbl = 0;
    e.out_dbl = 0;
    e.cas_in = 1;
    e.in_a = 2;
    e.in_c = 16;
    e.out_c = 8;
    e.out_a = 3;
    e.tile_rows = 8;
    e.in_pitch = 0;
    e.out_pitch = 8;
    e.out_pix = 1;
    e.out_addr = 32'h0008_0000;
    layers.delete();
    layers.push_back(d);
    layers.push_back(e);
    run_read_error(layers, job_base + 32'd64, 1, "look-ahead descriptor read error");

    // Output slot of a cascade producer
    $display("[%0d] cascaded map, read error on the consumer's descriptor", cycle);
    layers.delete();
    for (int i = 0; i < 2; i++) layers.push_back(chain_layer(i, 2));
    rd_err_addr = job_base + 32'd64;
    run_hold(layers, 1, CODE_AXI_RD, 1'b0, "map of a consumer whose descriptor read failed");
    rd_err_addr = 32'hFFFF_FFF0;

    $display("[%0d] cascaded map, consumer fails its check", cycle);
    layers[1].wgt_addr = 32'h0002_0004;
    run_hold(layers, 1, CODE_ALIGN, 1'b0, "map of a consumer that fails its check");

    // The consumer is CASOUT and its check waits for a read ahead that the DMA model withholds
    $display("[%0d] cascaded map, producer's record error while the consumer waits", cycle);
    layers.delete();
    for (int i = 0; i < 3; i++) layers.push_back(chain_layer(i, 3));
    desc_hold_addr = job_base + 32'd128;
    desc_hold = 1'b1;
    wr_err_addr = job_base + DESC_STAT_OFFSET;
    fork
      run_hold(layers, 0, CODE_AXI_WR, 1'b0, "map of a waiting consumer after a record error");
      begin
        // Keep the drain open well past the error
        while (!cmd_flush) @(posedge clk);
        repeat (200) @(posedge clk);
        let_go("record error");
      end
    join
    wr_err_addr = 32'hFFFF_FFF0;

    $display("[%0d] cascaded map kept through a check error after its consumer", cycle);
    layers.delete();
    for (int i = 0; i < 2; i++) layers.push_back(chain_layer(i, 2));
    layers.push_back(small_layer(2));
    layers[2].wgt_addr = 32'h0002_0004;
    run_hold(layers, 2, CODE_ALIGN, 1'b1, "map kept through a later check error");

    // The consumer is CASOUT and waits for its own read ahead, so that for a while only the
    // kept map names the slot
    $display("[%0d] cascaded map kept through a read error before its consumer starts", cycle);
    layers.delete();
    for (int i = 0; i < 3; i++) layers.push_back(chain_layer(i, 3));
    desc_hold_addr = job_base + 32'd128;
    desc_hold = 1'b1;
    rd_err_addr = desc_hold_addr;
    producer = ref_tag;
    fork
      run_hold(layers, 2, CODE_AXI_RD, 1'b1, "map kept through a later read error");
      begin
        // Fail the read ahead once the map is kept for a consumer that has not started
        while (!(post_layer_done && post_layer_done_tag == 4'(producer))) @(posedge clk);
        repeat (100) @(posedge clk);
        let_go("later read error");
      end
    join
    rd_err_addr = 32'hFFFF_FFF0;
    desc_hold_addr = 32'hFFFF_FFF0;

    $display("[%0d] cascaded map, abort while the consumer waits", cycle);
    layers.delete();
    for (int i = 0; i < 3; i++) layers.push_back(chain_layer(i, 3));
    run_hold_abort(layers, "map of a waiting consumer at an abort");

    // Tag window, with the status record responses withheld
    $display("[%0d] twelve stored layers at the tag window edge", cycle);
    layers.delete();
    for (int i = 0; i < 12; i++) layers.push_back(small_layer(i));
    run_window(layers, 8, "stored layers at the window edge");

    $display("[%0d] twelve cascaded layers at the tag window edge", cycle);
    layers.delete();
    for (int i = 0; i < 12; i++) layers.push_back(chain_layer(i, 12));
    run_window(layers, 7, "cascaded layers at the window edge");

    $display("[%0d] error response to the oldest of eight outstanding records", cycle);
    layers.delete();
    for (int i = 0; i < 12; i++) layers.push_back(small_layer(i));
    run_window_error(layers, "record error at the window edge");

    $display("[%0d] abort while the fetch waits for room", cycle);
    run_window_abort(layers, "abort at the window edge");
    $display("[%0d] fresh job from tag 0 after the abort", cycle);
    run_window(layers, 8, "window after an abort");

    expect_reg(REG_JOBS_DONE, 32'hFFFF_FFFF, 32'(ev_job_done), "JOBS_DONE");

    $display(
        "[%0d] checked %0d read, %0d compute and %0d store commands, %0d jobs done, %0d errors reported",
        cycle, rd_seen, cmp_seen, wr_seen, ev_job_done, ev_error);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
