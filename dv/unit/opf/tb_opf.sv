// Operand fetch unit testbench

module tb_opf;

  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int TEST_CYCLES = 300_000;
  localparam int MAX_ERRORS = 20;

  // Describe layers, commands and loads
  typedef struct {
    int op;
    bit act16;
    bit wgt16;
    bit s2;
    int kh;
    int kw;
    int pad_t;
    int pad_b;
    int pad_l;
    int pad_r;
    int in_w;
    int in_h;
    int in_c;
    int out_w;
    int out_h;
    int out_c;
    int in_wpp;
    int in_ng;
    int in_rw;
    int cpk;
    int nchunk;
    int group_words;
    int ngroups;
    int tag;
    bit out16;
    bit relu;
    bit pool;
    bit out_s2;
    int out_ng;
    int out_wpp;
    int out_rw;
  } layer_t;

  typedef struct {
    int y0;
    int rows;
    int in_row0;
    int in_slot;
    int in_ticket;
    bit in_release;
    int g0;
    int groups;
    int wgt_slot;
    bit wgt_release;
    int out_slot;
    int out_ticket;
    bit out_first;
    bit out_last;
    int out_row0;
    bit layer_last;
  } cmd_t;

  typedef struct {
    logic [NPU_COL_OPD_W-1:0] act;
    logic [NPU_ROW_OPD_W-1:0] wgt;
    bit reuse;
    int lmin;
    bit acc;
    bit first;
    bit last;
    logic [7:0] row_mask;
    logic [7:0] col_mask;
    int tag;
    int cmd_index;
    bit cmd_last;
  } set_t;

  typedef struct {
    int slot;
    int ticket;
    int row0;
    int nrows;
    int delay;
  } act_load_t;

  typedef struct {
    int slot;
    int base;
    int words;
    int delay;
  } wgt_load_t;

  // Drive clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic cmd_cmp_valid;
  logic [CCMD_W-1:0] cmd_cmp_cmd;
  wire opf_cmp_ready;
  logic cmd_flush;
  logic cmd_clear;
  logic [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  logic [SPAD_ACT_SLOTS-1:0] tok_act_full;
  logic [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  wire [SPAD_ACT_SLOTS-1:0] opf_act_release;
  wire [SPAD_WGT_SLOTS-1:0] opf_wgt_release;
  wire [SPAD_ACT_BANKS-1:0] opf_act_rd_en;
  wire [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr;
  logic [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] spad_act_rd_data;
  wire [SPAD_WGT_BANKS-1:0] opf_wgt_rd_en;
  wire [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr;
  logic [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] spad_wgt_rd_data;
  wire opf_set_valid;
  logic tenc_set_ready;
  wire [NPU_COL_OPD_W-1:0] opf_set_act;
  wire [NPU_ROW_OPD_W-1:0] opf_set_wgt;
  wire opf_set_wgt_reuse;
  wire [NPU_LEN_W-1:0] opf_set_lmin;
  wire opf_set_acc;
  wire opf_set_first;
  wire opf_set_last;
  wire [NPU_ROWS-1:0] opf_set_row_mask;
  wire [NPU_COLS-1:0] opf_set_col_mask;
  wire [NPU_TAG_W-1:0] opf_set_tag;
  wire opf_pass_valid;
  wire [PASS_W-1:0] opf_pass;
  logic post_pass_ready;
  wire opf_stat_wait_dma;
  wire [NPU_TAG_W-1:0] opf_stat_tag;

  wf_opf u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_cmp_valid    (cmd_cmp_valid),
      .cmd_cmp_cmd      (cmd_cmp_cmd),
      .opf_cmp_ready    (opf_cmp_ready),
      .cmd_flush        (cmd_flush),
      .cmd_clear        (cmd_clear),
      .tok_act_use      (tok_act_use),
      .tok_act_full     (tok_act_full),
      .tok_act_rows     ({SPAD_ACT_SLOTS * SPAD_ROWS_W{1'b0}}),
      .tok_wgt_full     (tok_wgt_full),
      .opf_act_release  (opf_act_release),
      .opf_wgt_release  (opf_wgt_release),
      .opf_act_rd_en    (opf_act_rd_en),
      .opf_act_rd_addr  (opf_act_rd_addr),
      .spad_act_rd_data (spad_act_rd_data),
      .opf_wgt_rd_en    (opf_wgt_rd_en),
      .opf_wgt_rd_addr  (opf_wgt_rd_addr),
      .spad_wgt_rd_data (spad_wgt_rd_data),
      .opf_set_valid    (opf_set_valid),
      .tenc_set_ready   (tenc_set_ready),
      .opf_set_act      (opf_set_act),
      .opf_set_wgt      (opf_set_wgt),
      .opf_set_wgt_reuse(opf_set_wgt_reuse),
      .opf_set_lmin     (opf_set_lmin),
      .opf_set_acc      (opf_set_acc),
      .opf_set_first    (opf_set_first),
      .opf_set_last     (opf_set_last),
      .opf_set_row_mask (opf_set_row_mask),
      .opf_set_col_mask (opf_set_col_mask),
      .opf_set_tag      (opf_set_tag),
      .opf_pass_valid   (opf_pass_valid),
      .opf_pass         (opf_pass),
      .post_pass_ready  (post_pass_ready),
      .opf_stat_wait_dma(opf_stat_wait_dma),
      .opf_stat_tag     (opf_stat_tag)
  );

  // Track test progress
  int errors = 0;
  int cycle = 0;
  string test_name;
  layer_t lay;
  cmd_t cmds[$];
  int in_map[];
  int wgt_ten[];
  longint unsigned params[];
  longint unsigned wstream[];
  set_t exp_sets[$];
  logic [PASS_W-1:0] exp_pass[$];
  act_load_t act_loads[$];
  wgt_load_t wgt_loads[$];
  bit need_act[int];
  int sets_seen;
  int passes_seen;
  int act_rel_expected[SPAD_ACT_SLOTS];
  int act_rel_seen[SPAD_ACT_SLOTS];
  int wgt_rel_expected;
  int wgt_rel_seen;
  bit perf_mode;
  bit random_ready;
  int wait_dma_cycles;
  bit wait_dma_tag_ok;
  int bubbles;
  bit aborting;
  bit stop_driver;
  int first_accept;
  int first_set;

  // Model scratchpad contents and the weight words each slot legally holds
  logic [SPAD_WORD_W-1:0] act_mem[SPAD_ACT_BANKS][SPAD_ACT_DEPTH];
  logic [SPAD_WORD_W-1:0] wgt_mem[SPAD_WGT_BANKS][SPAD_WGT_DEPTH];
  bit wgt_legal[SPAD_WGT_BANKS][SPAD_WGT_DEPTH];

  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // Derive layer values from the architecture formulas
  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic void derive(inout layer_t l);
    int wpf;
    int s;
    s   = l.s2 ? 2 : 1;
    wpf = l.wgt16 ? 4 : 2;
    if (l.op == OP_FC) begin
      l.kh = 1;
      l.kw = 1;
      l.in_w = 1;
      l.in_h = 1;
      l.out_w = 1;
      l.out_h = 1;
      l.s2 = 0;
      l.pad_t = 0;
      l.pad_b = 0;
      l.pad_l = 0;
      l.pad_r = 0;
    end else begin
      l.out_w = ((l.in_w + l.pad_l + l.pad_r - l.kw) >> l.s2) + 1;
      l.out_h = ((l.in_h + l.pad_t + l.pad_b - l.kh) >> l.s2) + 1;
    end
    if (l.op == OP_DWCONV) l.out_c = l.in_c;
    l.in_wpp = ceil_div(l.in_c, l.act16 ? 4 : 8);
    l.in_ng = (l.op == OP_FC) ? 0 : ceil_div(l.in_w, 8 * s) * s;
    l.in_rw = l.in_wpp * l.in_ng;
    l.cpk = (l.op == OP_DWCONV) ? 1 : ceil_div(l.in_c, 16);
    l.nchunk = l.cpk * l.kh * l.kw;
    if (l.op == OP_DWCONV) l.group_words = 8 + l.kh * l.kw * (l.wgt16 ? 2 : 1);
    else l.group_words = 8 + l.nchunk * 8 * wpf;
    l.ngroups = ceil_div(l.out_c, 8);
    l.out16 = $urandom_range(0, 1);
    l.relu = $urandom_range(0, 1);
    l.pool = $urandom_range(0, 1);
    l.out_s2 = $urandom_range(0, 1);
    l.out_ng = $urandom_range(1, 255);
    l.out_wpp = $urandom_range(1, 2047);
    l.out_rw = $urandom_range(1, 255);
  endfunction

  function automatic logic [CCMD_W-1:0] pack_cmd(layer_t l, cmd_t c);
    logic [CCMD_W-1:0] v;
    v = '0;
    v[CCMD_CTX_LSB+LCTX_OP_LSB+:LCTX_OP_W] = l.op[LCTX_OP_W-1:0];
    v[CCMD_CTX_LSB+LCTX_ACT16_LSB] = l.act16;
    v[CCMD_CTX_LSB+LCTX_WGT16_LSB] = l.wgt16;
    v[CCMD_CTX_LSB+LCTX_OUT16_LSB] = l.out16;
    v[CCMD_CTX_LSB+LCTX_RELU_LSB] = l.relu;
    v[CCMD_CTX_LSB+LCTX_POOL_LSB] = l.pool;
    v[CCMD_CTX_LSB+LCTX_S2_LSB] = l.s2;
    v[CCMD_CTX_LSB+LCTX_OUT_S2_LSB] = l.out_s2;
    v[CCMD_CTX_LSB+LCTX_KH_LSB+:LCTX_KH_W] = l.kh[LCTX_KH_W-1:0];
    v[CCMD_CTX_LSB+LCTX_KW_LSB+:LCTX_KW_W] = l.kw[LCTX_KW_W-1:0];
    v[CCMD_CTX_LSB+LCTX_PAD_T_LSB+:LCTX_PAD_T_W] = l.pad_t[LCTX_PAD_T_W-1:0];
    v[CCMD_CTX_LSB+LCTX_PAD_B_LSB+:LCTX_PAD_B_W] = l.pad_b[LCTX_PAD_B_W-1:0];
    v[CCMD_CTX_LSB+LCTX_PAD_L_LSB+:LCTX_PAD_L_W] = l.pad_l[LCTX_PAD_L_W-1:0];
    v[CCMD_CTX_LSB+LCTX_PAD_R_LSB+:LCTX_PAD_R_W] = l.pad_r[LCTX_PAD_R_W-1:0];
    v[CCMD_CTX_LSB+LCTX_IN_W_LSB+:LCTX_IN_W_W] = l.in_w[LCTX_IN_W_W-1:0];
    v[CCMD_CTX_LSB+LCTX_IN_H_LSB+:LCTX_IN_H_W] = l.in_h[LCTX_IN_H_W-1:0];
    v[CCMD_CTX_LSB+LCTX_IN_C_LSB+:LCTX_IN_C_W] = l.in_c[LCTX_IN_C_W-1:0];
    v[CCMD_CTX_LSB+LCTX_OUT_W_LSB+:LCTX_OUT_W_W] = l.out_w[LCTX_OUT_W_W-1:0];
    v[CCMD_CTX_LSB+LCTX_OUT_H_LSB+:LCTX_OUT_H_W] = l.out_h[LCTX_OUT_H_W-1:0];
    v[CCMD_CTX_LSB+LCTX_OUT_C_LSB+:LCTX_OUT_C_W] = l.out_c[LCTX_OUT_C_W-1:0];
    v[CCMD_CTX_LSB+LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W] = l.in_wpp[LCTX_IN_WPP_W-1:0];
    v[CCMD_CTX_LSB+LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W] = l.out_wpp[LCTX_OUT_WPP_W-1:0];
    v[CCMD_CTX_LSB+LCTX_IN_NG_LSB+:LCTX_IN_NG_W] = l.in_ng[LCTX_IN_NG_W-1:0];
    v[CCMD_CTX_LSB+LCTX_OUT_NG_LSB+:LCTX_OUT_NG_W] = l.out_ng[LCTX_OUT_NG_W-1:0];
    v[CCMD_CTX_LSB+LCTX_IN_RW_LSB+:LCTX_IN_RW_W] = l.in_rw[LCTX_IN_RW_W-1:0];
    v[CCMD_CTX_LSB+LCTX_OUT_RW_LSB+:LCTX_OUT_RW_W] = l.out_rw[LCTX_OUT_RW_W-1:0];
    v[CCMD_CTX_LSB+LCTX_CPK_LSB+:LCTX_CPK_W] = l.cpk[LCTX_CPK_W-1:0];
    v[CCMD_CTX_LSB+LCTX_NCHUNK_LSB+:LCTX_NCHUNK_W] = l.nchunk[LCTX_NCHUNK_W-1:0];
    v[CCMD_CTX_LSB+LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W] =
        l.group_words[LCTX_GROUP_WORDS_W-1:0];
    v[CCMD_CTX_LSB+LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W] = l.ngroups[LCTX_NGROUPS_W-1:0];
    v[CCMD_CTX_LSB+LCTX_TAG_LSB+:LCTX_TAG_W] = l.tag[LCTX_TAG_W-1:0];
    v[CCMD_Y0_LSB+:CCMD_Y0_W] = c.y0[CCMD_Y0_W-1:0];
    v[CCMD_ROWS_LSB+:CCMD_ROWS_W] = c.rows[CCMD_ROWS_W-1:0];
    v[CCMD_IN_ROW0_LSB+:CCMD_IN_ROW0_W] = c.in_row0[CCMD_IN_ROW0_W-1:0];
    v[CCMD_IN_SLOT_LSB+:CCMD_IN_SLOT_W] = c.in_slot[CCMD_IN_SLOT_W-1:0];
    v[CCMD_IN_TICKET_LSB+:CCMD_IN_TICKET_W] = c.in_ticket[CCMD_IN_TICKET_W-1:0];
    v[CCMD_IN_RELEASE_LSB] = c.in_release;
    v[CCMD_G0_LSB+:CCMD_G0_W] = c.g0[CCMD_G0_W-1:0];
    v[CCMD_GROUPS_LSB+:CCMD_GROUPS_W] = c.groups[CCMD_GROUPS_W-1:0];
    v[CCMD_WGT_SLOT_LSB] = c.wgt_slot[0];
    v[CCMD_WGT_RELEASE_LSB] = c.wgt_release;
    v[CCMD_OUT_SLOT_LSB+:CCMD_OUT_SLOT_W] = c.out_slot[CCMD_OUT_SLOT_W-1:0];
    v[CCMD_OUT_TICKET_LSB+:CCMD_OUT_TICKET_W] = c.out_ticket[CCMD_OUT_TICKET_W-1:0];
    v[CCMD_OUT_FIRST_LSB] = c.out_first;
    v[CCMD_OUT_LAST_LSB] = c.out_last;
    v[CCMD_OUT_ROW0_LSB+:CCMD_OUT_ROW0_W] = c.out_row0[CCMD_OUT_ROW0_W-1:0];
    v[CCMD_LAYER_LAST_LSB] = c.layer_last;
    return v;
  endfunction

  // Draw operand values, extremes included
  function automatic int rand_value(bit wide);
    int r;
    r = $urandom_range(0, 15);
    if (r == 0) return wide ? -32768 : -128;
    if (r == 1) return wide ? 32767 : 127;
    if (r == 2) return 0;
    return wide ? $signed($urandom_range(0, 65535)) - 32768 : $signed($urandom_range(0, 255)) - 128;
  endfunction

  function automatic int in_value(int iy, int ix, int ch);
    return in_map[(iy*lay.in_w+ix)*lay.in_c+ch];
  endfunction

  function automatic int wgt_value(int f, int ky, int kx, int ch);
    if (lay.op == OP_DWCONV) return wgt_ten[(f*lay.kh+ky)*lay.kw+kx];
    return wgt_ten[((f*lay.kh+ky)*lay.kw+kx)*lay.in_c+ch];
  endfunction

  function automatic void make_tensors();
    int nw;
    in_map = new[lay.in_h * lay.in_w * lay.in_c];
    foreach (in_map[i]) in_map[i] = rand_value(lay.act16);
    nw = (lay.op == OP_DWCONV) ? lay.out_c * lay.kh * lay.kw : lay.out_c * lay.kh * lay.kw * lay.in_c;
    wgt_ten = new[nw];
    foreach (wgt_ten[i]) wgt_ten[i] = rand_value(lay.wgt16);
    params = new[lay.ngroups * 8];
    foreach (params[i]) params[i] = {$urandom(), $urandom()};
  endfunction

  // Lay out the weight stream in the block's own order
  function automatic logic [63:0] pack_word(int vals[], bit wide);
    logic [63:0] w;
    w = '0;
    for (int i = 0; i < (wide ? 4 : 8); i++) begin
      if (wide) w[i*16+:16] = vals[i][15:0];
      else w[i*8+:8] = vals[i][7:0];
    end
    return w;
  endfunction

  function automatic void make_stream();
    int wpf;
    int per;
    int n;
    int vals[];
    wpf = lay.wgt16 ? 4 : 2;
    per = lay.wgt16 ? 4 : 8;
    wstream = new[lay.ngroups * lay.group_words];
    vals = new[8];
    for (int g = 0; g < lay.ngroups; g++) begin
      n = g * lay.group_words;
      for (int r = 0; r < 8; r++) wstream[n+r] = params[g*8+r];
      n += 8;
      if (lay.op == OP_DWCONV) begin
        for (int ky = 0; ky < lay.kh; ky++) begin
          for (int kx = 0; kx < lay.kw; kx++) begin
            for (int r = 0; r < 8; r++) begin
              vals[r] = (g * 8 + r < lay.out_c) ? wgt_value(g * 8 + r, ky, kx, 0) :
                  rand_value(lay.wgt16);
            end
            if (lay.wgt16) begin
              wstream[n]   = pack_word('{vals[0], vals[1], vals[2], vals[3], 0, 0, 0, 0}, 1);
              wstream[n+1] = pack_word('{vals[4], vals[5], vals[6], vals[7], 0, 0, 0, 0}, 1);
              n += 2;
            end else begin
              wstream[n] = pack_word(vals, 0);
              n += 1;
            end
          end
        end
      end else begin
        for (int ky = 0; ky < lay.kh; ky++) begin
          for (int kx = 0; kx < lay.kw; kx++) begin
            for (int cg = 0; cg < lay.cpk; cg++) begin
              for (int r = 0; r < 8; r++) begin
                for (int j = 0; j < wpf; j++) begin
                  for (int b = 0; b < per; b++) begin
                    automatic int ch = cg * 16 + j * per + b;
                    automatic int f = g * 8 + r;
                    if (f >= lay.out_c) vals[b] = rand_value(lay.wgt16);
                    else if (ch >= lay.in_c) vals[b] = 0;
                    else vals[b] = wgt_value(f, ky, kx, ch);
                  end
                  wstream[n+r*wpf+j] = pack_word(vals, lay.wgt16);
                end
              end
              n += 8 * wpf;
            end
          end
        end
      end
    end
  endfunction

  // Lay out activation words in the banks
  function automatic logic [63:0] pixel_word(int iy, int ix, int w);
    int per;
    int vals[];
    per  = lay.act16 ? 4 : 8;
    vals = new[8];
    for (int b = 0; b < per; b++) begin
      automatic int ch = w * per + b;
      vals[b] = (ch < lay.in_c) ? in_value(iy, ix, ch) : 0;
    end
    return pack_word(vals, lay.act16);
  endfunction

  function automatic int act_bank(int ix, int w);
    return ((ix >> lay.s2) + w) % 8;
  endfunction

  function automatic int act_addr(int slot, int r, int ix, int w);
    int sh;
    sh = lay.s2;
    return slot * 192 + (r * lay.in_wpp + w) * lay.in_ng + (((ix >> (3 + sh)) << sh) | (ix & sh));
  endfunction

  function automatic int fc_bank(int w);
    int wpc;
    wpc = lay.act16 ? 4 : 2;
    return (w / wpc) % 8;
  endfunction

  function automatic int fc_addr(int slot, int w);
    int wpc;
    wpc = lay.act16 ? 4 : 2;
    return slot * 192 + ((w / wpc) >> 3) * wpc + (w % wpc);
  endfunction

  // Predict operand sets and pass records
  function automatic logic [PASS_W-1:0] pass_record(cmd_t c, int g, int yp, int x0, int nrows,
                                                    int ncols, bit first_pass, bit last_pass);
    logic [PASS_W-1:0] p;
    int nf;
    nf = (lay.out_c - 8 * g >= 8) ? 8 : lay.out_c - 8 * g;
    p = '0;
    p[PASS_OUT16_LSB] = lay.out16;
    p[PASS_RELU_LSB] = lay.relu;
    p[PASS_POOL_LSB] = lay.pool;
    p[PASS_OUT_S2_LSB] = lay.out_s2;
    p[PASS_OUT_NG_LSB+:PASS_OUT_NG_W] = lay.out_ng[PASS_OUT_NG_W-1:0];
    p[PASS_OUT_WPP_LSB+:PASS_OUT_WPP_W] = lay.out_wpp[PASS_OUT_WPP_W-1:0];
    p[PASS_OUT_RW_LSB+:PASS_OUT_RW_W] = lay.out_rw[PASS_OUT_RW_W-1:0];
    p[PASS_OUT_W_LSB+:PASS_OUT_W_W] = lay.out_w[PASS_OUT_W_W-1:0];
    p[PASS_OUT_H_LSB+:PASS_OUT_H_W] = lay.out_h[PASS_OUT_H_W-1:0];
    p[PASS_OUT_C_LSB+:PASS_OUT_C_W] = lay.out_c[PASS_OUT_C_W-1:0];
    p[PASS_Y_LSB+:PASS_Y_W] = yp[PASS_Y_W-1:0];
    p[PASS_X0_LSB+:PASS_X0_W] = x0[PASS_X0_W-1:0];
    p[PASS_NROWS_LSB+:PASS_NROWS_W] = nrows[PASS_NROWS_W-1:0];
    p[PASS_NCOLS_LSB+:PASS_NCOLS_W] = ncols[PASS_NCOLS_W-1:0];
    p[PASS_F0_LSB+:PASS_F0_W] = 14'(8 * g);
    p[PASS_NF_LSB+:PASS_NF_W] = nf[PASS_NF_W-1:0];
    p[PASS_OUT_SLOT_LSB+:PASS_OUT_SLOT_W] = c.out_slot[PASS_OUT_SLOT_W-1:0];
    p[PASS_OUT_TICKET_LSB+:PASS_OUT_TICKET_W] = c.out_ticket[PASS_OUT_TICKET_W-1:0];
    p[PASS_CLAIM_LSB] = c.out_first && first_pass;
    p[PASS_FILL_LSB] = c.out_last && last_pass;
    p[PASS_OUT_ROW0_LSB+:PASS_OUT_ROW0_W] = c.out_row0[PASS_OUT_ROW0_W-1:0];
    p[PASS_TAG_LSB+:PASS_TAG_W] = lay.tag[PASS_TAG_W-1:0];
    p[PASS_LAYER_LAST_LSB] = c.layer_last && last_pass;
    for (int r = 0; r < 8; r++) p[PASS_PARAMS_LSB+r*64+:64] = params[g*8+r];
    return p;
  endfunction

  function automatic int lmin_of(bit last_chunk, int n);
    int a_r;
    int w_words;
    int w_r;
    int wpc;
    int l;
    wpc = lay.act16 ? 4 : 2;
    if (lay.op == OP_DWCONV) begin
      a_r = lay.act16 ? 2 : 1;
      w_words = lay.wgt16 ? 2 : 1;
    end else begin
      a_r = (wpc < lay.in_wpp) ? wpc : lay.in_wpp;
      w_words = lay.wgt16 ? 32 : 16;
    end
    w_r = ceil_div(w_words + (last_chunk ? 8 : 0), 4);
    l   = 4;
    if (2 * a_r > l) l = 2 * a_r;
    if (ceil_div(2 * w_r, n) > l) l = ceil_div(2 * w_r, n);
    return l;
  endfunction

  function automatic void add_step(cmd_t c, int cmd_index, int g, int y, int x0, int ncols, int ky,
                                   int kx, int cg, int acc, bit first, bit last, int lmin,
                                   bit cmd_last);
    set_t st;
    int   s;
    int   f;
    int   nf;
    int   wpc;
    s = lay.s2 ? 2 : 1;
    f = 8 * g;
    nf = (lay.out_c - f >= 8) ? 8 : lay.out_c - f;
    wpc = lay.act16 ? 4 : 2;
    st.act = '0;
    st.wgt = '0;

    // Predict activations and note the words they come from
    for (int col = 0; col < ncols; col++) begin
      automatic int iy = y * s + ky - lay.pad_t;
      automatic int ix = (x0 + col) * s + kx - lay.pad_l;
      if (lay.op == OP_FC) begin
        for (int l = 0; l < 16; l++) begin
          automatic int ch = cg * 16 + l;
          if (ch < lay.in_c) st.act[(col*16+l)*16+:16] = 16'(in_map[ch]);
        end
        for (int j = 0; j < wpc; j++) begin
          automatic int w = cg * wpc + j;
          if (w < lay.in_wpp) need_act[fc_bank(w)*1024+fc_addr(c.in_slot, w)] = 1;
        end
      end else if (iy >= 0 && iy < lay.in_h && ix >= 0 && ix < lay.in_w) begin
        if (lay.op == OP_DWCONV) begin
          for (int l = f % 16; l < f % 16 + 8; l++) begin
            automatic int ch = f - f % 16 + l;
            if (ch < lay.in_c) st.act[(col*16+l)*16+:16] = 16'(in_value(iy, ix, ch));
          end
          for (int j = 0; j < (lay.act16 ? 2 : 1); j++) begin
            automatic int w = (lay.act16 ? f / 4 : f / 8) + j;
            if (w < lay.in_wpp) begin
              need_act[act_bank(ix, w)*1024+act_addr(c.in_slot, iy-c.in_row0, ix, w)] = 1;
            end
          end
        end else begin
          for (int l = 0; l < 16; l++) begin
            automatic int ch = cg * 16 + l;
            if (ch < lay.in_c) st.act[(col*16+l)*16+:16] = 16'(in_value(iy, ix, ch));
          end
          for (int j = 0; j < wpc; j++) begin
            automatic int w = cg * wpc + j;
            if (w < lay.in_wpp) begin
              need_act[act_bank(ix, w)*1024+act_addr(c.in_slot, iy-c.in_row0, ix, w)] = 1;
            end
          end
        end
      end
    end

    // Predict the weights of the filters in this group
    for (int r = 0; r < nf; r++) begin
      if (lay.op == OP_DWCONV) begin
        st.wgt[(r*16+(f+r)%16)*16+:16] = 16'(wgt_value(f + r, ky, kx, 0));
      end else begin
        for (int l = 0; l < 16; l++) begin
          automatic int ch = cg * 16 + l;
          if (ch < lay.in_c) st.wgt[(r*16+l)*16+:16] = 16'(wgt_value(f + r, ky, kx, ch));
        end
      end
    end

    st.reuse = acc;
    st.acc = acc;
    st.first = first;
    st.last = last;
    st.lmin = lmin;
    st.row_mask = 8'((1 << nf) - 1);
    st.col_mask = 8'((1 << ncols) - 1);
    st.tag = lay.tag;
    st.cmd_index = cmd_index;
    st.cmd_last = cmd_last;
    exp_sets.push_back(st);
  endfunction

  function automatic void expect_cmd(cmd_t c, int cmd_index);
    int npass;
    int pass_index;
    int ys;
    int xs;
    ys = (lay.op == OP_FC) ? 1 : (c.rows + 1) / 2;
    xs = (lay.op == OP_FC) ? 1 : ceil_div(lay.out_w, 8);
    npass = c.groups * ys * xs;
    pass_index = 0;
    for (int g = c.g0; g < c.g0 + c.groups; g++) begin
      for (int yi = 0; yi < ys; yi++) begin
        for (int xi = 0; xi < xs; xi++) begin
          automatic int yp = (lay.op == OP_FC) ? 0 : c.y0 + 2 * yi;
          automatic int x0 = 8 * xi;
          automatic int nrows = (lay.op != OP_FC && yp + 1 < c.y0 + c.rows) ? 2 : 1;
          automatic int ncols = (lay.out_w - x0 >= 8) ? 8 : lay.out_w - x0;
          automatic int kcount = 0;
          automatic int nchunk = (lay.op == OP_DWCONV) ? lay.kh * lay.kw : lay.nchunk;
          exp_pass.push_back(pass_record(
                             c, g, yp, x0, nrows, ncols, pass_index == 0, pass_index == npass - 1));
          for (int ky = 0; ky < lay.kh; ky++) begin
            for (int kx = 0; kx < lay.kw; kx++) begin
              for (int cg = 0; cg < lay.cpk; cg++) begin
                automatic bit last_chunk = (kcount == nchunk - 1);
                automatic int lm = lmin_of(last_chunk, nrows);
                for (int row = 0; row < nrows; row++) begin
                  add_step(c, cmd_index, g, yp + row, x0, ncols, ky, kx, cg, row,
                           kcount == 0 && row == 0, last_chunk && row == nrows - 1, lm,
                           pass_index == npass - 1 && last_chunk && row == nrows - 1);
                end
                kcount++;
              end
            end
          end
          pass_index++;
        end
      end
    end
  endfunction

  // Model tokens and DMA fills
  logic [SPAD_TICKET_W-1:0] use_count[SPAD_ACT_SLOTS];
  always_comb begin
    for (int s = 0; s < SPAD_ACT_SLOTS; s++)
    tok_act_use[s*SPAD_TICKET_W+:SPAD_TICKET_W] = use_count[s];
  end

  task automatic fill_act_garbage(int slot);
    for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
      for (int a = slot * 192; a < slot * 192 + 192; a++) act_mem[b][a] = {$urandom(), $urandom()};
    end
  endtask

  task automatic act_dma();
    act_load_t ld;
    while (1) begin
      @(posedge clk);
      if (act_loads.size() == 0) continue;
      ld = act_loads[0];
      if (use_count[ld.slot] != ld.ticket[SPAD_TICKET_W-1:0] || tok_act_full[ld.slot]) continue;
      void'(act_loads.pop_front());
      fill_act_garbage(ld.slot);
      if (lay.op == OP_FC) begin
        for (int w = 0; w < lay.in_wpp; w++) begin
          automatic int per = lay.act16 ? 4 : 8;
          automatic int vals[] = new[8];
          for (int b = 0; b < per; b++) begin
            vals[b] = (w * per + b < lay.in_c) ? in_map[w*per+b] : 0;
          end
          act_mem[fc_bank(w)][fc_addr(ld.slot, w)] = pack_word(vals, lay.act16);
        end
      end else begin
        for (int r = 0; r < ld.nrows; r++) begin
          for (int ix = 0; ix < lay.in_w; ix++) begin
            for (int w = 0; w < lay.in_wpp; w++) begin
              act_mem[act_bank(ix, w)][act_addr(ld.slot, r, ix, w)] =
                  pixel_word(ld.row0 + r, ix, w);
            end
          end
        end
      end
      repeat (ld.delay) @(posedge clk);
      tok_act_full[ld.slot] <= 1'b1;
    end
  endtask

  task automatic wgt_dma();
    wgt_load_t ld;
    while (1) begin
      @(posedge clk);
      if (wgt_loads.size() == 0) continue;
      ld = wgt_loads[0];
      if (tok_wgt_full[ld.slot]) continue;
      void'(wgt_loads.pop_front());
      for (int i = 0; i < SPAD_WGT_SLOT_WORDS; i++) begin
        automatic int b = i % 4;
        automatic int a = ld.slot * 512 + i / 4;
        if (i < ld.words) begin
          wgt_mem[b][a]   = wstream[ld.base+i];
          wgt_legal[b][a] = 1;
        end else begin
          wgt_mem[b][a]   = {$urandom(), $urandom()};
          wgt_legal[b][a] = 0;
        end
      end
      repeat (ld.delay) @(posedge clk);
      tok_wgt_full[ld.slot] <= 1'b1;
    end
  endtask

  // Return slots on release pulses
  always @(posedge clk) begin
    if (rst_n && !cmd_clear) begin
      for (int s = 0; s < SPAD_ACT_SLOTS; s++) begin
        if (opf_act_release[s]) begin
          if (!tok_act_full[s]) fail($sformatf("activation slot %0d released while empty", s));
          tok_act_full[s] <= 1'b0;
          use_count[s] <= use_count[s] + 1'b1;
          act_rel_seen[s]++;
        end
      end
      for (int s = 0; s < SPAD_WGT_SLOTS; s++) begin
        if (opf_wgt_release[s]) begin
          if (!tok_wgt_full[s]) fail($sformatf("weight slot %0d released while empty", s));
          tok_wgt_full[s] <= 1'b0;
          for (int i = 0; i < 512; i++) begin
            for (int b = 0; b < 4; b++) wgt_legal[b][s*512+i] = 0;
          end
          wgt_rel_seen++;
        end
      end
    end
  end

  // Answer reads two cycles after the request
  logic [SPAD_ACT_BANKS*SPAD_WORD_W-1:0] act_q1;
  logic [SPAD_WGT_BANKS*SPAD_WORD_W-1:0] wgt_q1;
  always @(posedge clk) begin
    for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
      automatic int a = opf_act_rd_addr[b*SPAD_ACT_AW+:SPAD_ACT_AW];
      if (opf_act_rd_en[b]) begin
        act_q1[b*64+:64] <= (a < SPAD_ACT_DEPTH) ? act_mem[b][a] : 64'hx;
        if (rst_n && !cmd_clear && !need_act.exists(b * 1024 + a)) begin
          fail($sformatf("activation read of bank %0d addr %0d is not needed by any step", b, a));
        end
      end else begin
        act_q1[b*64+:64] <= {$urandom(), $urandom()};
      end
    end
    for (int b = 0; b < SPAD_WGT_BANKS; b++) begin
      automatic int a = opf_wgt_rd_addr[b*SPAD_WGT_AW+:SPAD_WGT_AW];
      if (opf_wgt_rd_en[b]) begin
        wgt_q1[b*64+:64] <= wgt_mem[b][a];
        if (rst_n && !cmd_clear && !wgt_legal[b][a]) begin
          fail($sformatf("weight read of bank %0d addr %0d outside the loaded words", b, a));
        end
      end else begin
        wgt_q1[b*64+:64] <= {$urandom(), $urandom()};
      end
    end
    spad_act_rd_data <= act_q1;
    spad_wgt_rd_data <= wgt_q1;
  end

  // Model the term encoder, stepping each set for its minimum length
  int step_left;
  bit step_pending;
  int pending_len;
  bit cmd_open;
  always @(posedge clk) begin
    if (perf_mode) begin
      if (step_left > 1) begin
        step_left <= step_left - 1;
      end else if (step_pending) begin
        step_left <= pending_len;
        step_pending <= 1'b0;
      end else begin
        step_left <= 0;
        if (cmd_open) bubbles++;
      end
    end
  end

  always @(negedge clk) begin
    if (perf_mode) tenc_set_ready <= !step_pending;
    else if (random_ready) tenc_set_ready <= ($urandom_range(0, 99) < 60);
    else tenc_set_ready <= 1'b1;
    post_pass_ready <= perf_mode ? 1'b1 : ($urandom_range(0, 99) < 70);
  end

  // Compare every set and pass record
  function automatic string pass_text(logic [PASS_W-1:0] p);
    return $sformatf(
        "y %0d x0 %0d rows %0d cols %0d f0 %0d nf %0d claim %0d fill %0d last %0d",
        p[PASS_Y_LSB+:PASS_Y_W],
        p[PASS_X0_LSB+:PASS_X0_W],
        p[PASS_NROWS_LSB+:PASS_NROWS_W],
        p[PASS_NCOLS_LSB+:PASS_NCOLS_W],
        p[PASS_F0_LSB+:PASS_F0_W],
        p[PASS_NF_LSB+:PASS_NF_W],
        p[PASS_CLAIM_LSB],
        p[PASS_FILL_LSB],
        p[PASS_LAYER_LAST_LSB]
    );
  endfunction

  function automatic string lane_diff(logic [2047:0] got, logic [2047:0] exp);
    shortint got_value;
    shortint exp_value;
    for (int i = 0; i < 128; i++) begin
      got_value = got[i*16+:16];
      exp_value = exp[i*16+:16];
      if (got_value != exp_value) begin
        return $sformatf(
            "first difference at unit %0d lane %0d: got %0d expected %0d",
            i / 16,
            i % 16,
            got_value,
            exp_value
        );
      end
    end
    return "";
  endfunction

  always @(posedge clk) begin
    if (opf_set_valid && first_set < 0) first_set = cycle;
    if (cmd_cmp_valid && opf_cmp_ready && first_accept < 0) first_accept = cycle;
    if (rst_n && !cmd_clear && !aborting && opf_set_valid && tenc_set_ready) begin
      if (exp_sets.size() == 0) begin
        fail("unexpected operand set");
      end else begin
        automatic set_t e = exp_sets.pop_front();
        if (opf_set_act !== e.act)
          fail($sformatf("set %0d activations: %s", sets_seen, lane_diff(opf_set_act, e.act)));
        if (opf_set_wgt !== e.wgt)
          fail($sformatf("set %0d weights: %s", sets_seen, lane_diff(opf_set_wgt, e.wgt)));
        if (opf_set_lmin != e.lmin)
          fail($sformatf("set %0d lmin %0d expected %0d", sets_seen, opf_set_lmin, e.lmin));
        if (opf_set_wgt_reuse != e.reuse || opf_set_acc != e.acc || opf_set_first != e.first ||
            opf_set_last != e.last) begin
          fail($sformatf(
               "set %0d flags reuse/acc/first/last %b%b%b%b expected %b%b%b%b",
               sets_seen,
               opf_set_wgt_reuse,
               opf_set_acc,
               opf_set_first,
               opf_set_last,
               e.reuse,
               e.acc,
               e.first,
               e.last
               ));
        end
        if (opf_set_row_mask != e.row_mask || opf_set_col_mask != e.col_mask) begin
          fail($sformatf(
               "set %0d masks %h/%h expected %h/%h",
               sets_seen,
               opf_set_row_mask,
               opf_set_col_mask,
               e.row_mask,
               e.col_mask
               ));
        end
        if (opf_set_tag != e.tag[3:0]) fail($sformatf("set %0d tag %0d", sets_seen, opf_set_tag));
        if (perf_mode) begin
          step_pending <= 1'b1;
          pending_len  <= opf_set_lmin;
        end
        cmd_open <= !e.cmd_last;
        sets_seen++;
      end
    end
    if (rst_n && !cmd_clear && !aborting && opf_pass_valid && post_pass_ready) begin
      if (exp_pass.size() == 0) begin
        fail("unexpected pass record");
      end else begin
        automatic logic [PASS_W-1:0] e = exp_pass.pop_front();
        if (opf_pass !== e) begin
          fail($sformatf(
               "pass %0d record differs: got %s, expected %s",
               passes_seen,
               pass_text(
                   opf_pass
               ),
               pass_text(
                   e
               )
               ));
          if (opf_pass[PASS_W-1:PASS_PARAMS_LSB] !== e[PASS_W-1:PASS_PARAMS_LSB]) begin
            fail($sformatf("pass %0d parameter words differ", passes_seen));
          end
        end
        passes_seen++;
      end
    end
    if (opf_stat_wait_dma) begin
      wait_dma_cycles++;
      if (opf_stat_tag == lay.tag[3:0]) wait_dma_tag_ok = 1;
    end
  end

  // Drive commands with random gaps
  task automatic drive_cmds();
    int gap;
    foreach (cmds[i]) begin
      gap = $urandom_range(0, 3);
      if (gap != 0) begin
        cmd_cmp_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      cmd_cmp_valid <= 1'b1;
      cmd_cmp_cmd   <= pack_cmd(lay, cmds[i]);
      do @(negedge clk); while (!opf_cmp_ready && !stop_driver);
      @(posedge clk);
      if (stop_driver) return;
    end
    cmd_cmp_valid <= 1'b0;
  endtask

  // Run one layer through its commands
  task automatic run_test(string name, bit perf);
    int start;
    string mode;
    test_name = name;
    perf_mode = perf;
    bubbles = 0;
    cmd_open = 0;
    sets_seen = 0;
    passes_seen = 0;
    wait_dma_cycles = 0;
    wait_dma_tag_ok = 0;
    exp_sets.delete();
    exp_pass.delete();
    need_act.delete();
    foreach (cmds[i]) expect_cmd(cmds[i], i);
    mode = perf ? ", sink always ready" : "";
    $display("[%0d] %s: %0d commands, %0d sets, %0d passes%s", cycle, name, cmds.size(),
             exp_sets.size(), exp_pass.size(), mode);
    for (int s = 0; s < SPAD_ACT_SLOTS; s++) begin
      act_rel_expected[s] = 0;
      act_rel_seen[s] = 0;
    end
    foreach (cmds[i]) if (cmds[i].in_release) act_rel_expected[cmds[i].in_slot]++;
    wgt_rel_seen = 0;

    // Let the first tiles arrive before the commands in a throughput run
    if (perf) begin
      while (!(tok_act_full[cmds[0].in_slot] && tok_wgt_full[cmds[0].wgt_slot])) @(posedge clk);
    end
    start = cycle;
    first_accept = -1;
    first_set = -1;
    stop_driver = 0;
    fork
      drive_cmds();
    join_none
    while ((exp_sets.size() != 0 || exp_pass.size() != 0) && cycle - start < TEST_CYCLES) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (exp_sets.size() != 0 || exp_pass.size() != 0) begin
      fail($sformatf(
           "timed out with %0d sets and %0d passes outstanding", exp_sets.size(), exp_pass.size()));
    end
    for (int s = 0; s < SPAD_ACT_SLOTS; s++) begin
      if (act_rel_seen[s] != act_rel_expected[s]) begin
        fail($sformatf(
             "activation slot %0d released %0d times, expected %0d",
             s,
             act_rel_seen[s],
             act_rel_expected[s]
             ));
      end
    end
    if (wgt_rel_seen != wgt_rel_expected) begin
      fail($sformatf("weight slots released %0d times, expected %0d", wgt_rel_seen, wgt_rel_expected
           ));
    end
    if (perf && bubbles != 0) fail($sformatf("%0d idle step cycles inside a command", bubbles));
    if (perf) begin
      $display("[%0d] %s: startup latency %0d cycles from command acceptance to the first set",
               cycle, name, first_set - first_accept);
    end
    $display("[%0d] %s: done in %0d cycles, %0d sets checked, %0d dma wait cycles", cycle, name,
             cycle - start, sets_seen, wait_dma_cycles);
    perf_mode = 0;
  endtask

  // Reset the token model between layers
  task automatic reset_tokens();
    @(posedge clk);
    for (int s = 0; s < SPAD_ACT_SLOTS; s++) begin
      tok_act_full[s] <= 1'b0;
      use_count[s] <= 3'(s + $urandom_range(0, 7));
    end
    tok_wgt_full <= '0;
    act_loads.delete();
    wgt_loads.delete();
    cmds.delete();
    @(posedge clk);
  endtask

  // Plan a convolution or depthwise layer in row tiles and weight tiles
  task automatic plan_conv(int tile_rows, int tile_groups, int first_wslot, int act_delay);
    int nrt;
    int nwt;
    int wslot;
    int s;
    int kh_span;
    s = lay.s2 ? 2 : 1;
    nrt = ceil_div(lay.out_h, tile_rows);
    nwt = ceil_div(lay.ngroups, tile_groups);
    wslot = first_wslot;
    wgt_rel_expected = 0;
    for (int rt = 0; rt < nrt; rt++) begin
      automatic int y0 = rt * tile_rows;
      automatic int rows = (lay.out_h - y0 < tile_rows) ? lay.out_h - y0 : tile_rows;
      automatic int lo = y0 * s - lay.pad_t;
      automatic int hi = (y0 + rows - 1) * s + lay.kh - 1 - lay.pad_t;
      automatic int aslot = rt % 2;
      automatic act_load_t al;
      if (lo < 0) lo = 0;
      if (hi > lay.in_h - 1) hi = lay.in_h - 1;
      al.slot   = aslot;
      al.ticket = use_count[aslot] + rt / 2;
      al.row0   = lo;
      al.nrows  = hi - lo + 1;
      al.delay  = (rt == 0) ? act_delay : $urandom_range(0, 30);
      act_loads.push_back(al);
      for (int wt = 0; wt < nwt; wt++) begin
        automatic cmd_t c;
        automatic wgt_load_t wl;
        automatic int g0 = wt * tile_groups;
        automatic int groups = (lay.ngroups - g0 < tile_groups) ? lay.ngroups - g0 : tile_groups;
        automatic bit reload = (nwt > 1) || rt == 0;
        if (reload) begin
          wl.slot  = wslot;
          wl.base  = g0 * lay.group_words;
          wl.words = groups * lay.group_words;
          wl.delay = $urandom_range(0, 20);
          wgt_loads.push_back(wl);
        end
        c.y0 = y0;
        c.rows = rows;
        c.in_row0 = lo;
        c.in_slot = aslot;
        c.in_ticket = al.ticket;
        c.in_release = (wt == nwt - 1);
        c.g0 = g0;
        c.groups = groups;
        c.wgt_slot = wslot;
        c.wgt_release = (nwt > 1) || (rt == nrt - 1);
        c.out_slot = 2 + rt % 2;
        c.out_ticket = $urandom_range(0, 7);
        c.out_first = (wt == 0);
        c.out_last = (wt == nwt - 1);
        c.out_row0 = y0;
        c.layer_last = (rt == nrt - 1) && (wt == nwt - 1);
        cmds.push_back(c);
        if (c.wgt_release) begin
          wgt_rel_expected++;
          wslot = 1 - wslot;
        end
      end
    end
  endtask

  // Plan a fully connected layer whose weights stream through both slots
  task automatic plan_fc(int first_wslot);
    cmd_t c;
    act_load_t al;
    int total;
    int nseg;
    total = lay.ngroups * lay.group_words;
    nseg = ceil_div(total, SPAD_WGT_SLOT_WORDS);
    al.slot = 1;
    al.ticket = use_count[1];
    al.row0 = 0;
    al.nrows = 1;
    al.delay = 5;
    act_loads.push_back(al);
    for (int sgm = 0; sgm < nseg; sgm++) begin
      automatic wgt_load_t wl;
      wl.slot  = (first_wslot + sgm) % 2;
      wl.base  = sgm * SPAD_WGT_SLOT_WORDS;
      wl.words = (total - wl.base < SPAD_WGT_SLOT_WORDS) ? total - wl.base : SPAD_WGT_SLOT_WORDS;
      wl.delay = $urandom_range(0, 40);
      wgt_loads.push_back(wl);
    end
    wgt_rel_expected = nseg;
    c.y0 = 0;
    c.rows = 1;
    c.in_row0 = 0;
    c.in_slot = 1;
    c.in_ticket = al.ticket;
    c.in_release = 1;
    c.g0 = 0;
    c.groups = lay.ngroups;
    c.wgt_slot = first_wslot;
    c.wgt_release = 1;
    c.out_slot = 3;
    c.out_ticket = 5;
    c.out_first = 1;
    c.out_last = 1;
    c.out_row0 = 0;
    c.layer_last = 1;
    cmds.push_back(c);
  endtask

  function automatic layer_t new_layer(int op, bit act16, bit wgt16, bit s2, int k, int pad,
                                       int in_w, int in_h, int in_c, int out_c, int tag);
    layer_t l;
    l.op = op;
    l.act16 = act16;
    l.wgt16 = wgt16;
    l.s2 = s2;
    l.kh = k;
    l.kw = k;
    l.pad_t = pad;
    l.pad_b = pad;
    l.pad_l = pad;
    l.pad_r = pad;
    l.in_w = in_w;
    l.in_h = in_h;
    l.in_c = in_c;
    l.out_c = out_c;
    l.tag = tag;
    derive(l);
    return l;
  endfunction

  task automatic conv_test(string name, layer_t l, int tile_rows, int tile_groups, bit perf,
                           int act_delay);
    reset_tokens();
    lay = l;
    make_tensors();
    make_stream();
    plan_conv(tile_rows, tile_groups, $urandom_range(0, 1), act_delay);
    run_test(name, perf);
  endtask

  task automatic fc_test(string name, layer_t l, bit perf);
    reset_tokens();
    lay = l;
    make_tensors();
    make_stream();
    plan_fc($urandom_range(0, 1));
    run_test(name, perf);
  endtask

  // Abort a layer part way with flush and clear
  task automatic abort_test(string name, layer_t l, int sets_before);
    reset_tokens();
    lay = l;
    make_tensors();
    make_stream();
    plan_conv(2, 1, 0, 0);
    test_name = name;
    exp_sets.delete();
    exp_pass.delete();
    need_act.delete();
    foreach (cmds[i]) expect_cmd(cmds[i], i);
    $display("[%0d] %s: flush and clear after %0d of %0d sets", cycle, name, sets_before,
             exp_sets.size());
    sets_seen   = 0;
    stop_driver = 0;
    fork
      drive_cmds();
    join_none
    while (sets_seen < sets_before) @(posedge clk);
    aborting = 1;
    cmd_flush <= 1'b1;
    repeat (3) @(posedge clk);
    stop_driver = 1;
    repeat (9) @(posedge clk);
    cmd_clear <= 1'b1;
    @(posedge clk);
    cmd_clear <= 1'b0;
    cmd_flush <= 1'b0;
    cmd_cmp_valid <= 1'b0;
    repeat (100) @(posedge clk);
    if (opf_set_valid || opf_pass_valid) fail("output still valid after clear");
    if (opf_act_rd_en != 0 || opf_wgt_rd_en != 0) fail("reads issued after clear");
    aborting = 0;
    $display("[%0d] %s: aborted with %0d sets taken", cycle, name, sets_seen);
  endtask

  // Draw a random convolution or depthwise layer that fits its slots
  task automatic random_conv_test(int index, bit perf);
    layer_t l;
    int s;
    int in_rows;
    int tile_rows;
    int tile_groups;
    bit fits;
    string kind;
    fits = 0;
    while (!fits) begin
      l.op = ($urandom_range(0, 3) == 0) ? OP_DWCONV : OP_CONV;
      l.act16 = $urandom_range(0, 1);
      l.wgt16 = $urandom_range(0, 1);
      l.s2 = $urandom_range(0, 1);
      l.kh = $urandom_range(1, 7);
      l.kw = $urandom_range(1, 7);
      l.pad_t = $urandom_range(0, 3);
      l.pad_b = $urandom_range(0, 3);
      l.pad_l = $urandom_range(0, 3);
      l.pad_r = $urandom_range(0, 3);
      l.in_w = $urandom_range(1, 20);
      l.in_h = $urandom_range(1, 12);
      l.in_c = $urandom_range(1, 40);
      l.out_c = $urandom_range(1, 20);
      l.tag = index % 16;
      if (l.in_w + l.pad_l + l.pad_r < l.kw || l.in_h + l.pad_t + l.pad_b < l.kh) continue;
      derive(l);
      s = l.s2 ? 2 : 1;
      tile_rows = 2 * $urandom_range(1, 3);
      in_rows = (tile_rows - 1) * s + l.kh;
      if (in_rows * l.in_rw > SPAD_ACT_SLOT_WORDS) continue;
      if (l.group_words > SPAD_WGT_SLOT_WORDS) continue;
      tile_groups = SPAD_WGT_SLOT_WORDS / l.group_words;
      if (tile_groups > l.ngroups) tile_groups = l.ngroups;
      tile_groups = $urandom_range(1, tile_groups);
      fits = 1;
    end
    kind = (l.op == OP_DWCONV) ? "dw" : "conv";
    conv_test($sformatf(
              "random_%0d_%s_k%0dx%0d_s%0d_a%0d_w%0d",
              index,
              kind,
              l.kh,
              l.kw,
              s,
              l.act16 ? 16 : 8,
              l.wgt16 ? 16 : 8
              ), l, tile_rows, tile_groups, perf, 0);
  endtask

  // Count cycles and stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Run the test list
  initial begin
    layer_t l;
    cmd_cmp_valid = 1'b0;
    cmd_cmp_cmd = '0;
    cmd_flush = 1'b0;
    cmd_clear = 1'b0;
    tok_act_full = '0;
    tok_wgt_full = '0;
    tenc_set_ready = 1'b0;
    post_pass_ready = 1'b0;
    random_ready = 1'b1;
    perf_mode = 1'b0;
    aborting = 1'b0;
    stop_driver = 1'b0;
    step_left = 0;
    step_pending = 0;
    for (int s = 0; s < SPAD_ACT_SLOTS; s++) use_count[s] = 3'(s);
    for (int s = 0; s < SPAD_ACT_SLOTS; s++) fill_act_garbage(s);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      act_dma();
      wgt_dma();
    join_none
    repeat (5) @(posedge clk);

    // op act16 wgt16 s2 k pad in_w in_h in_c out_c tag
    l = new_layer(OP_CONV, 0, 0, 0, 3, 1, 12, 7, 20, 12, 1);
    conv_test("conv3x3_s1_int8", l, 4, 2, 0, 120);
    if (wait_dma_cycles == 0 || !wait_dma_tag_ok) fail("no token wait seen with a late input tile");

    l = new_layer(OP_CONV, 1, 0, 1, 7, 3, 15, 11, 6, 8, 2);
    conv_test("conv7x7_s2_pad3_a16", l, 6, 1, 0, 0);

    l = new_layer(OP_CONV, 0, 0, 1, 5, 2, 13, 9, 40, 10, 3);
    conv_test("conv5x5_s2_pad2_int8", l, 2, 1, 0, 0);

    l = new_layer(OP_CONV, 1, 1, 0, 1, 0, 9, 7, 16, 20, 4);
    conv_test("conv1x1_int16_tiles", l, 4, 2, 0, 0);

    l = new_layer(OP_CONV, 0, 1, 0, 2, 0, 10, 5, 9, 8, 5);
    l.pad_t = 1;
    l.pad_l = 1;
    derive(l);
    conv_test("conv2x2_w16_asym_pad", l, 3, 1, 0, 0);

    l = new_layer(OP_DWCONV, 0, 0, 0, 3, 1, 10, 5, 24, 24, 6);
    conv_test("dw3x3_s1_int8", l, 4, 3, 0, 0);

    l = new_layer(OP_DWCONV, 1, 1, 1, 5, 2, 11, 9, 12, 12, 7);
    conv_test("dw5x5_s2_int16", l, 2, 1, 0, 0);

    l = new_layer(OP_FC, 0, 0, 0, 1, 0, 1, 1, 256, 80, 8);
    fc_test("fc_int8_two_segments", l, 0);

    l = new_layer(OP_FC, 1, 1, 0, 1, 0, 1, 1, 72, 200, 9);
    fc_test("fc_int16_three_segments", l, 0);

    // Abort a layer and start afresh
    l = new_layer(OP_CONV, 0, 0, 0, 3, 1, 12, 7, 20, 12, 14);
    abort_test("abort_conv3x3", l, 37);
    l = new_layer(OP_CONV, 0, 0, 1, 3, 1, 12, 7, 20, 12, 15);
    conv_test("after_abort_conv3x3_s2", l, 4, 2, 0, 0);

    // Sweep random shapes
    for (int i = 0; i < 16; i++) random_conv_test(i, i >= 13);

    // Check back-to-back steps at the minimum length
    l = new_layer(OP_CONV, 0, 0, 0, 3, 1, 16, 7, 16, 16, 10);
    conv_test("perf_conv3x3_int8", l, 8, 2, 1, 0);

    l = new_layer(OP_CONV, 1, 1, 0, 3, 1, 12, 5, 20, 12, 11);
    conv_test("perf_conv3x3_int16", l, 5, 2, 1, 0);

    l = new_layer(OP_DWCONV, 0, 0, 0, 3, 1, 12, 4, 16, 16, 12);
    conv_test("perf_dw3x3_int8", l, 4, 2, 1, 0);

    l = new_layer(OP_FC, 0, 0, 0, 1, 0, 1, 1, 200, 24, 13);
    fc_test("perf_fc_int8", l, 1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
