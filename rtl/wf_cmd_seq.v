// Layer tiling and command issue

module wf_cmd_seq (
    clk,
    rst_n,
    clr,
    flush,
    err_valid,
    err_tag,
    in_valid,
    in_ready,
    in_ctx,
    entry_free,
    start_valid,
    rd_valid,
    rd_cmd,
    rd_ready,
    wr_valid,
    wr_cmd,
    wr_last,
    wr_ready,
    cmp_valid,
    cmp_cmd,
    cmp_ready,
    tok_act_use,
    stores_done,
    busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STORE_TABLE = 8;
  localparam integer NUM_W = RCMD_FENCE_W;
  localparam integer WORDS_W = 26;
  localparam [WORDS_W-1:0] SEGMENT_WORDS = SPAD_WGT_SLOT_WORDS[WORDS_W-1:0];
  localparam [SPAD_TICKET_W-1:0] TICKET_LIMIT = {SPAD_TICKET_W{1'b1}};

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_SETUP = 5'd1;
  localparam [4:0] S_LEAD = 5'd2;
  localparam [4:0] S_RT_CALC = 5'd3;
  localparam [4:0] S_RT_ROWS = 5'd4;
  localparam [4:0] S_RT_MUL = 5'd5;
  localparam [4:0] S_ACT_TICKET = 5'd6;
  localparam [4:0] S_FENCE_END = 5'd7;
  localparam [4:0] S_FENCE_CMP = 5'd8;
  localparam [4:0] S_ACT_BUILD = 5'd9;
  localparam [4:0] S_ACT_SEND = 5'd10;
  localparam [4:0] S_GT_CALC = 5'd11;
  localparam [4:0] S_WGT_BUILD = 5'd12;
  localparam [4:0] S_WGT_SEND = 5'd13;
  localparam [4:0] S_CMP_TICKET = 5'd14;
  localparam [4:0] S_CMP_BUILD = 5'd15;
  localparam [4:0] S_CMP_SEND = 5'd16;
  localparam [4:0] S_ST_ADDR = 5'd17;
  localparam [4:0] S_ST_BUILD = 5'd18;
  localparam [4:0] S_ST_SEND = 5'd19;
  localparam [4:0] S_RT_NEXT = 5'd20;
  localparam [4:0] S_FC_CALC = 5'd21;
  localparam [4:0] S_FCW_CALC = 5'd22;
  localparam [4:0] S_FCW_BUILD = 5'd23;
  localparam [4:0] S_FCW_SEND = 5'd24;
  localparam [4:0] S_HALT = 5'd25;

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire flush;
  input wire err_valid;
  input wire [NPU_TAG_W-1:0] err_tag;
  input wire in_valid;
  output wire in_ready;
  input wire [LCTX_W-1:0] in_ctx;
  input wire [1:0] entry_free;
  output wire start_valid;
  output reg rd_valid;
  output reg [RCMD_W-1:0] rd_cmd;
  input wire rd_ready;
  output reg wr_valid;
  output reg [WCMD_W-1:0] wr_cmd;
  output reg wr_last;
  input wire wr_ready;
  output reg cmp_valid;
  output reg [CCMD_W-1:0] cmp_cmd;
  input wire cmp_ready;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [NUM_W-1:0] stores_done;
  output wire busy;

  reg [4:0] seq_state;
  reg [LCTX_W-1:0] seq_ctx;

  // Layer context fields
  wire [LCTX_OP_W-1:0] ctx_op = seq_ctx[LCTX_OP_LSB+:LCTX_OP_W];
  wire ctx_act16 = seq_ctx[LCTX_ACT16_LSB];
  wire ctx_pool = seq_ctx[LCTX_POOL_LSB];
  wire ctx_s2 = seq_ctx[LCTX_S2_LSB];
  wire ctx_cas_in = seq_ctx[LCTX_CAS_IN_LSB];
  wire ctx_cas_out = seq_ctx[LCTX_CAS_OUT_LSB];
  wire [LCTX_KH_W-1:0] ctx_kh = seq_ctx[LCTX_KH_LSB+:LCTX_KH_W];
  wire [LCTX_PAD_T_W-1:0] ctx_pad_t = seq_ctx[LCTX_PAD_T_LSB+:LCTX_PAD_T_W];
  wire [LCTX_IN_W_W-1:0] ctx_in_w = seq_ctx[LCTX_IN_W_LSB+:LCTX_IN_W_W];
  wire [LCTX_IN_H_W-1:0] ctx_in_h = seq_ctx[LCTX_IN_H_LSB+:LCTX_IN_H_W];
  wire [LCTX_OUT_H_W-1:0] ctx_out_h = seq_ctx[LCTX_OUT_H_LSB+:LCTX_OUT_H_W];
  wire [LCTX_ST_W_W-1:0] ctx_st_w = seq_ctx[LCTX_ST_W_LSB+:LCTX_ST_W_W];
  wire [LCTX_IN_WPP_W-1:0] ctx_in_wpp = seq_ctx[LCTX_IN_WPP_LSB+:LCTX_IN_WPP_W];
  wire [LCTX_OUT_WPP_W-1:0] ctx_out_wpp = seq_ctx[LCTX_OUT_WPP_LSB+:LCTX_OUT_WPP_W];
  wire [LCTX_IN_NG_W-1:0] ctx_in_ng = seq_ctx[LCTX_IN_NG_LSB+:LCTX_IN_NG_W];
  wire [LCTX_OUT_NG_W-1:0] ctx_out_ng = seq_ctx[LCTX_OUT_NG_LSB+:LCTX_OUT_NG_W];
  wire [LCTX_IN_RW_W-1:0] ctx_in_rw = seq_ctx[LCTX_IN_RW_LSB+:LCTX_IN_RW_W];
  wire [LCTX_OUT_RW_W-1:0] ctx_out_rw = seq_ctx[LCTX_OUT_RW_LSB+:LCTX_OUT_RW_W];
  wire [LCTX_GROUP_WORDS_W-1:0] ctx_group_words = seq_ctx[LCTX_GROUP_WORDS_LSB+:LCTX_GROUP_WORDS_W];
  wire [LCTX_NGROUPS_W-1:0] ctx_ngroups = seq_ctx[LCTX_NGROUPS_LSB+:LCTX_NGROUPS_W];
  wire [LCTX_TILE_ROWS_W-1:0] ctx_tile_rows = seq_ctx[LCTX_TILE_ROWS_LSB+:LCTX_TILE_ROWS_W];
  wire [LCTX_TILE_GROUPS_W-1:0] ctx_tile_groups = seq_ctx[LCTX_TILE_GROUPS_LSB+:LCTX_TILE_GROUPS_W];
  wire [LCTX_IN_A_W-1:0] ctx_in_a = seq_ctx[LCTX_IN_A_LSB+:LCTX_IN_A_W];
  wire [LCTX_IN_B_W-1:0] ctx_in_b = seq_ctx[LCTX_IN_B_LSB+:LCTX_IN_B_W];
  wire ctx_in_dbl = seq_ctx[LCTX_IN_DBL_LSB];
  wire [LCTX_OUT_A_W-1:0] ctx_out_a = seq_ctx[LCTX_OUT_A_LSB+:LCTX_OUT_A_W];
  wire [LCTX_OUT_B_W-1:0] ctx_out_b = seq_ctx[LCTX_OUT_B_LSB+:LCTX_OUT_B_W];
  wire ctx_out_dbl = seq_ctx[LCTX_OUT_DBL_LSB];
  wire [31:0] ctx_in_addr = seq_ctx[LCTX_IN_ADDR_LSB+:LCTX_IN_ADDR_W];
  wire [31:0] ctx_wgt_addr = seq_ctx[LCTX_WGT_ADDR_LSB+:LCTX_WGT_ADDR_W];
  wire [31:0] ctx_out_addr = seq_ctx[LCTX_OUT_ADDR_LSB+:LCTX_OUT_ADDR_W];
  wire [LCTX_IN_PITCH_W-1:0] ctx_in_pitch = seq_ctx[LCTX_IN_PITCH_LSB+:LCTX_IN_PITCH_W];
  wire [LCTX_OUT_PITCH_W-1:0] ctx_out_pitch = seq_ctx[LCTX_OUT_PITCH_LSB+:LCTX_OUT_PITCH_W];
  wire [LCTX_OUT_PIX_W-1:0] ctx_out_pix = seq_ctx[LCTX_OUT_PIX_LSB+:LCTX_OUT_PIX_W];
  wire [NPU_TAG_W-1:0] ctx_tag = seq_ctx[LCTX_TAG_LSB+:LCTX_TAG_W];
  wire ctx_fc = (ctx_op == OP_FC);

  // Loop state
  reg [9:0] seq_y0;
  reg [10:0] seq_ys;
  reg seq_rt_first;
  reg seq_rt_odd;
  reg seq_rt_last;
  reg [7:0] seq_rows;
  reg [10:0] seq_g0;
  reg [7:0] seq_groups;
  reg seq_gt_first;
  reg seq_gt_last;
  reg seq_g_multi;
  reg seq_wgt_early;
  reg [WORDS_W-1:0] seq_tile_words;
  reg [WORDS_W-1:0] seq_total_words;
  reg [WORDS_W-1:0] seq_wgt_off;
  reg [WORDS_W-1:0] seq_wgt_words;
  reg [9:0] seq_in_row0;
  reg [9:0] seq_in_rows;
  reg [9:0] seq_st_row0;
  reg [9:0] seq_st_rows;
  reg [1:0] seq_in_slot;
  reg [1:0] seq_out_slot;
  reg [SPAD_TICKET_W-1:0] seq_in_ticket;
  reg [SPAD_TICKET_W-1:0] seq_out_ticket;
  reg seq_wgt_ptr;
  reg seq_wgt_slot;
  reg [21:0] seq_act_off;
  reg [21:0] seq_act_span;
  reg [21:0] seq_st_off;
  reg [21:0] seq_st_span;
  reg [31:0] seq_load_lo;
  reg [32:0] seq_load_hi;
  reg [24:0] seq_load_len;
  reg [31:0] seq_st_lo;
  reg [24:0] seq_st_len;
  reg [STORE_TABLE-1:0] seq_overlap;
  reg [SPAD_TICKET_W-1:0] seq_issue[0:SPAD_ACT_SLOTS-1];

  // Store table, newest entry first
  reg [STORE_TABLE-1:0] store_valid;
  reg [NUM_W-1:0] store_num[0:STORE_TABLE-1];
  reg [31:0] store_lo[0:STORE_TABLE-1];
  reg [32:0] store_hi[0:STORE_TABLE-1];
  reg [NUM_W-1:0] store_next;
  reg store_dropped;
  reg [NUM_W-1:0] store_drop_num;

  // Stop before the failing layer
  wire [NPU_TAG_W-1:0] tag_gap = ctx_tag - err_tag;
  wire seq_stop = flush || (err_valid && !tag_gap[NPU_TAG_W-1]);
  wire [NPU_TAG_W-1:0] in_tag = in_ctx[LCTX_TAG_LSB+:LCTX_TAG_W];
  wire [NPU_TAG_W-1:0] in_gap = in_tag - err_tag;
  wire in_allowed = !flush && (!err_valid || in_gap[NPU_TAG_W-1]);

  assign in_ready = (seq_state == S_IDLE) && in_valid && entry_free[in_tag[0]] && in_allowed;
  assign start_valid = in_ready;
  assign busy = (seq_state != S_IDLE);

  // Ticket headroom keeps fewer than eight uses of a slot in flight
  wire [SPAD_TICKET_W-1:0] in_use = tok_act_use[seq_in_slot*SPAD_TICKET_W+:SPAD_TICKET_W];
  wire [SPAD_TICKET_W-1:0] out_use = tok_act_use[seq_out_slot*SPAD_TICKET_W+:SPAD_TICKET_W];
  wire [SPAD_TICKET_W-1:0] in_pending = seq_issue[seq_in_slot] - in_use;
  wire [SPAD_TICKET_W-1:0] out_pending = seq_issue[seq_out_slot] - out_use;
  wire out_first = ctx_cas_out ? (seq_rt_first && seq_gt_first) : seq_gt_first;
  wire out_last = ctx_cas_out ? (seq_rt_last && seq_gt_last) : seq_gt_last;

  // Row tile arithmetic, whose top bits are zero for any checked layer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] rows_left = ctx_out_h - seq_y0;
  wire [9:0] tile_rows_wide = {2'd0, ctx_tile_rows};
  wire [10:0] pad_t_wide = {9'd0, ctx_pad_t};
  wire [10:0] in_end_raw = seq_ys + ({3'd0, seq_rows - 8'd1} << ctx_s2) + {8'd0, ctx_kh};
  wire [10:0] in_end_pad = in_end_raw - pad_t_wide;
  wire [10:0] in_h_wide = {1'b0, ctx_in_h};
  wire [10:0] in_end = (in_end_raw <= pad_t_wide) ? 11'd0 : ((in_end_pad < in_h_wide) ? in_end_pad : in_h_wide);
  wire [10:0] in_row0_wide = {1'b0, seq_in_row0};
  wire [10:0] in_rows_wide = (in_end > in_row0_wide) ? (in_end - in_row0_wide) : 11'd0;
  wire [10:0] groups_left = ctx_ngroups - seq_g0;
  wire [10:0] tile_groups_wide = {3'd0, ctx_tile_groups};
  wire [WORDS_W-1:0] fc_left = seq_total_words - seq_wgt_off;
  /* verilator lint_on UNUSEDSIGNAL */

  // Choose the fence of a load
  reg [NUM_W-1:0] fence_value;
  reg fence_hit;
  integer entry;
  wire [NUM_W-1:0] drop_gap = stores_done - (store_drop_num + 1'b1);

  always @(*) begin
    fence_value = stores_done;
    fence_hit   = 1'b0;
    for (entry = STORE_TABLE - 1; entry >= 0; entry = entry - 1) begin
      if (seq_overlap[entry]) begin
        fence_value = store_num[entry] + 1'b1;
        fence_hit   = 1'b1;
      end
    end
    if (!fence_hit && store_dropped && drop_gap[NUM_W-1]) fence_value = store_next;
  end

  // Step through tiles and commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= S_IDLE;
      rd_valid  <= 1'b0;
      wr_valid  <= 1'b0;
      cmp_valid <= 1'b0;
    end else if (clr) begin
      seq_state <= S_IDLE;
      rd_valid  <= 1'b0;
      wr_valid  <= 1'b0;
      cmp_valid <= 1'b0;
    end else begin
      case (seq_state)
        S_IDLE: if (in_ready) seq_state <= S_SETUP;

        S_SETUP: seq_state <= S_LEAD;

        // Give slot power at least two cycles before the first command
        S_LEAD: seq_state <= ctx_fc ? S_FC_CALC : S_RT_CALC;

        S_RT_CALC: seq_state <= S_RT_ROWS;

        S_RT_ROWS: seq_state <= S_RT_MUL;

        // Load the first weight tile ahead of the first input rows, so that the first
        // step waits only for the rows it reads
        S_RT_MUL: seq_state <= (ctx_cas_in || (seq_rt_first && !ctx_fc)) ? S_GT_CALC : S_ACT_TICKET;

        S_ACT_TICKET: if (in_pending != TICKET_LIMIT) seq_state <= S_FENCE_END;

        S_FENCE_END: seq_state <= S_FENCE_CMP;

        S_FENCE_CMP: seq_state <= S_ACT_BUILD;

        S_ACT_BUILD: begin
          if (seq_stop) seq_state <= S_HALT;
          else begin
            rd_valid  <= 1'b1;
            seq_state <= S_ACT_SEND;
          end
        end

        S_ACT_SEND: begin
          if (rd_ready) begin
            rd_valid  <= 1'b0;
            seq_state <= (ctx_fc || seq_wgt_early) ? S_CMP_TICKET : S_GT_CALC;
          end
        end

        S_GT_CALC: seq_state <= (seq_g_multi || seq_rt_first) ? S_WGT_BUILD : S_CMP_TICKET;

        S_WGT_BUILD: begin
          if (seq_stop) seq_state <= S_HALT;
          else begin
            rd_valid  <= 1'b1;
            seq_state <= S_WGT_SEND;
          end
        end

        S_WGT_SEND: begin
          if (rd_ready) begin
            rd_valid  <= 1'b0;
            seq_state <= seq_wgt_early ? S_ACT_TICKET : S_CMP_TICKET;
          end
        end

        S_CMP_TICKET: if (!out_first || (out_pending != TICKET_LIMIT)) seq_state <= S_CMP_BUILD;

        S_CMP_BUILD: begin
          if (seq_stop) seq_state <= S_HALT;
          else begin
            cmp_valid <= 1'b1;
            seq_state <= S_CMP_SEND;
          end
        end

        S_CMP_SEND: begin
          if (cmp_ready) begin
            cmp_valid <= 1'b0;
            if (ctx_fc) seq_state <= S_FCW_CALC;
            else if (!seq_gt_last) seq_state <= S_GT_CALC;
            else if (ctx_cas_out) seq_state <= S_RT_NEXT;
            else seq_state <= S_ST_ADDR;
          end
        end

        S_ST_ADDR: seq_state <= S_ST_BUILD;

        S_ST_BUILD: begin
          if (seq_stop) seq_state <= S_HALT;
          else begin
            wr_valid  <= 1'b1;
            seq_state <= S_ST_SEND;
          end
        end

        S_ST_SEND: begin
          if (wr_ready) begin
            wr_valid  <= 1'b0;
            seq_state <= S_RT_NEXT;
          end
        end

        S_RT_NEXT: seq_state <= seq_rt_last ? S_IDLE : S_RT_CALC;

        S_FC_CALC: seq_state <= S_RT_MUL;

        S_FCW_CALC: seq_state <= S_FCW_BUILD;

        S_FCW_BUILD: begin
          if (seq_stop) seq_state <= S_HALT;
          else begin
            rd_valid  <= 1'b1;
            seq_state <= S_FCW_SEND;
          end
        end

        S_FCW_SEND: begin
          if (rd_ready) begin
            rd_valid <= 1'b0;
            if (seq_wgt_off + seq_wgt_words < seq_total_words) seq_state <= S_FCW_CALC;
            else if (ctx_cas_out) seq_state <= S_RT_NEXT;
            else seq_state <= S_ST_ADDR;
          end
        end

        default: seq_state <= S_HALT;
      endcase
    end
  end

  // Layer setup and loop counters
  always @(posedge clk) begin
    case (seq_state)
      S_IDLE: begin
        if (in_ready) seq_ctx <= in_ctx;
        seq_y0       <= 10'd0;
        seq_ys       <= 11'd0;
        seq_rt_first <= 1'b1;
        seq_rt_odd   <= 1'b0;
        seq_g0       <= 11'd0;
        seq_wgt_off  <= {WORDS_W{1'b0}};
        seq_gt_first <= 1'b1;
      end

      S_SETUP: begin
        seq_tile_words  <= ctx_tile_groups * ctx_group_words;
        seq_total_words <= ctx_ngroups * ctx_group_words;
        seq_g_multi     <= (tile_groups_wide < ctx_ngroups);
      end

      S_RT_CALC: begin
        seq_rows    <= (tile_rows_wide < rows_left) ? ctx_tile_rows : rows_left[7:0];
        seq_rt_last <= (tile_rows_wide >= rows_left);
        seq_in_row0 <= (seq_ys > pad_t_wide) ? seq_ys[9:0] - {8'd0, ctx_pad_t} : 10'd0;
        seq_in_slot <= (ctx_in_dbl && seq_rt_odd) ? ctx_in_b : ctx_in_a;
        seq_out_slot <= (ctx_out_dbl && seq_rt_odd) ? ctx_out_b : ctx_out_a;
      end

      S_RT_ROWS: begin
        seq_in_rows <= in_rows_wide[9:0];
        seq_st_row0 <= ctx_pool ? {1'b0, seq_y0[9:1]} : seq_y0;
        seq_st_rows <= {2'd0, ctx_pool ? {1'b0, seq_rows[7:1]} : seq_rows};
      end

      S_FC_CALC: begin
        seq_rows     <= 8'd1;
        seq_rt_last  <= 1'b1;
        seq_in_row0  <= 10'd0;
        seq_in_rows  <= 10'd1;
        seq_st_row0  <= 10'd0;
        seq_st_rows  <= 10'd1;
        seq_in_slot  <= ctx_in_a;
        seq_out_slot <= ctx_out_a;
        seq_groups   <= ctx_ngroups[7:0];
        seq_gt_last  <= 1'b1;
      end

      S_RT_MUL: begin
        seq_wgt_early <= seq_rt_first && !ctx_cas_in && !ctx_fc;
        seq_act_off <= seq_in_row0 * ctx_in_pitch;
        seq_act_span <= seq_in_rows * ctx_in_pitch;
        seq_st_off <= seq_st_row0 * ctx_out_pitch;
        seq_st_span <= seq_st_rows * ctx_out_pitch;
      end

      S_ACT_TICKET: begin
        seq_load_lo  <= ctx_in_addr + {7'd0, seq_act_off, 3'd0};
        seq_load_len <= {seq_act_span, 3'd0};
      end

      S_FENCE_END: seq_load_hi <= {1'b0, seq_load_lo} + {8'd0, seq_load_len};

      S_ACT_SEND: if (rd_ready) seq_wgt_early <= 1'b0;

      S_GT_CALC: begin
        seq_groups <= (tile_groups_wide < groups_left) ? ctx_tile_groups : groups_left[7:0];
        seq_gt_last <= (tile_groups_wide >= groups_left);
        seq_wgt_words <= (tile_groups_wide >= groups_left) ? (seq_total_words - seq_wgt_off) : seq_tile_words;
      end

      S_CMP_SEND: begin
        if (cmp_ready && !seq_gt_last) begin
          seq_g0       <= seq_g0 + tile_groups_wide;
          seq_wgt_off  <= seq_wgt_off + seq_tile_words;
          seq_gt_first <= 1'b0;
        end
      end

      S_ST_ADDR: begin
        seq_st_lo  <= ctx_out_addr + {7'd0, seq_st_off, 3'd0};
        seq_st_len <= {seq_st_span, 3'd0};
      end

      S_RT_NEXT: begin
        seq_y0       <= seq_y0 + tile_rows_wide;
        seq_ys       <= seq_ys + ({1'b0, tile_rows_wide} << ctx_s2);
        seq_rt_first <= 1'b0;
        seq_rt_odd   <= !seq_rt_odd;
        seq_g0       <= 11'd0;
        seq_wgt_off  <= {WORDS_W{1'b0}};
        seq_gt_first <= 1'b1;
      end

      S_FCW_CALC: seq_wgt_words <= (fc_left > SEGMENT_WORDS) ? SEGMENT_WORDS : fc_left;

      S_FCW_SEND: if (rd_ready) seq_wgt_off <= seq_wgt_off + seq_wgt_words;

      default: ;
    endcase
  end

  // Fence overlap against the store table
  integer slot_index;

  always @(posedge clk) begin
    for (slot_index = 0; slot_index < STORE_TABLE; slot_index = slot_index + 1) begin
      seq_overlap[slot_index] <= store_valid[slot_index] && (seq_load_len != 25'd0) &&
          ({1'b0, seq_load_lo} < store_hi[slot_index]) && ({1'b0, store_lo[slot_index]} < seq_load_hi);
    end
  end

  // Tickets, weight ring and store table
  wire act_ticket_take = (seq_state == S_ACT_TICKET) && (in_pending != TICKET_LIMIT);
  wire out_ticket_take = (seq_state == S_CMP_TICKET) && out_first && (out_pending != TICKET_LIMIT);
  wire wgt_sent = ((seq_state == S_WGT_SEND) || (seq_state == S_FCW_SEND)) && rd_ready;
  wire store_sent = (seq_state == S_ST_SEND) && wr_ready;
  wire [32:0] store_hi_new = {1'b0, seq_st_lo} + {8'd0, seq_st_len};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot_index = 0; slot_index < SPAD_ACT_SLOTS; slot_index = slot_index + 1)
      seq_issue[slot_index] <= {SPAD_TICKET_W{1'b0}};
      seq_in_ticket  <= {SPAD_TICKET_W{1'b0}};
      seq_out_ticket <= {SPAD_TICKET_W{1'b0}};
      seq_wgt_ptr    <= 1'b0;
      seq_wgt_slot   <= 1'b0;
      store_valid    <= {STORE_TABLE{1'b0}};
      store_next     <= {NUM_W{1'b0}};
      store_dropped  <= 1'b0;
      store_drop_num <= {NUM_W{1'b0}};
    end else if (clr) begin
      for (slot_index = 0; slot_index < SPAD_ACT_SLOTS; slot_index = slot_index + 1)
      seq_issue[slot_index] <= {SPAD_TICKET_W{1'b0}};
      seq_wgt_ptr   <= 1'b0;
      store_valid   <= {STORE_TABLE{1'b0}};
      store_next    <= {NUM_W{1'b0}};
      store_dropped <= 1'b0;
    end else begin
      if (in_ready && in_ctx[LCTX_CAS_IN_LSB]) seq_in_ticket <= seq_out_ticket;

      if (act_ticket_take) begin
        seq_in_ticket <= seq_issue[seq_in_slot];
        seq_issue[seq_in_slot] <= seq_issue[seq_in_slot] + 1'b1;
      end

      if (out_ticket_take) begin
        seq_out_ticket <= seq_issue[seq_out_slot];
        seq_issue[seq_out_slot] <= seq_issue[seq_out_slot] + 1'b1;
      end

      if (wgt_sent) begin
        seq_wgt_ptr <= !seq_wgt_ptr;
        if ((seq_state == S_WGT_SEND) || (seq_wgt_off == {WORDS_W{1'b0}}))
          seq_wgt_slot <= seq_wgt_ptr;
      end

      if (store_sent) begin
        store_valid <= {store_valid[STORE_TABLE-2:0], (seq_st_len != 25'd0)};
        store_next  <= store_next + 1'b1;
        if (store_valid[STORE_TABLE-1]) begin
          store_dropped  <= 1'b1;
          store_drop_num <= store_num[STORE_TABLE-1];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (store_sent) begin
      store_num[0] <= store_next;
      store_lo[0]  <= seq_st_lo;
      store_hi[0]  <= store_hi_new;
      for (slot_index = 1; slot_index < STORE_TABLE; slot_index = slot_index + 1) begin
        store_num[slot_index] <= store_num[slot_index-1];
        store_lo[slot_index]  <= store_lo[slot_index-1];
        store_hi[slot_index]  <= store_hi[slot_index-1];
      end
    end
  end

  // Build commands
  wire [WORDS_W-1:0] wgt_words_addr = seq_wgt_off;

  always @(posedge clk) begin
    if ((seq_state == S_ACT_BUILD) && !seq_stop) begin
      rd_cmd <= {RCMD_W{1'b0}};
      rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W] <= ctx_fc ? RCMD_FCIN : RCMD_ACT;
      rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W] <= ctx_tag;
      rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W] <= seq_load_lo;
      rd_cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W] <= seq_in_slot;
      rd_cmd[RCMD_TICKET_LSB+:RCMD_TICKET_W] <= seq_in_ticket;
      rd_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W] <= ctx_fc ? {3'd0, ctx_in_wpp} : {RCMD_WORDS_W{1'b0}};
      rd_cmd[RCMD_ROWS_LSB+:RCMD_ROWS_W] <= seq_in_rows;
      rd_cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W] <= ctx_fc ? 10'd1 : ctx_in_w;
      rd_cmd[RCMD_WPP_LSB+:RCMD_WPP_W] <= ctx_in_wpp;
      rd_cmd[RCMD_PITCH_LSB+:RCMD_PITCH_W] <= ctx_in_pitch;
      rd_cmd[RCMD_S2_LSB] <= ctx_fc ? 1'b0 : ctx_s2;
      rd_cmd[RCMD_NG_LSB+:RCMD_NG_W] <= ctx_fc ? 8'd0 : ctx_in_ng;
      rd_cmd[RCMD_RW_LSB+:RCMD_RW_W] <= ctx_fc ? 8'd0 : ctx_in_rw;
      rd_cmd[RCMD_ACT16_LSB] <= ctx_act16;
      rd_cmd[RCMD_FENCE_LSB+:RCMD_FENCE_W] <= fence_value;
    end else if (((seq_state == S_WGT_BUILD) || (seq_state == S_FCW_BUILD)) && !seq_stop) begin
      rd_cmd <= {RCMD_W{1'b0}};
      rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W] <= RCMD_WGT;
      rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W] <= ctx_tag;
      rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W] <= ctx_wgt_addr + {3'd0, wgt_words_addr, 3'd0};
      rd_cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W] <= {1'b0, seq_wgt_ptr};
      rd_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W] <= seq_wgt_words[RCMD_WORDS_W-1:0];
    end
  end

  always @(posedge clk) begin
    if ((seq_state == S_CMP_BUILD) && !seq_stop) begin
      cmp_cmd[CCMD_CTX_LSB+:CCMD_CTX_W] <= seq_ctx;
      cmp_cmd[CCMD_Y0_LSB+:CCMD_Y0_W] <= seq_y0;
      cmp_cmd[CCMD_ROWS_LSB+:CCMD_ROWS_W] <= seq_rows;
      cmp_cmd[CCMD_IN_ROW0_LSB+:CCMD_IN_ROW0_W] <= ctx_cas_in ? 10'd0 : seq_in_row0;
      cmp_cmd[CCMD_IN_SLOT_LSB+:CCMD_IN_SLOT_W] <= seq_in_slot;
      cmp_cmd[CCMD_IN_TICKET_LSB+:CCMD_IN_TICKET_W] <= seq_in_ticket;
      cmp_cmd[CCMD_IN_RELEASE_LSB] <= seq_gt_last;
      cmp_cmd[CCMD_G0_LSB+:CCMD_G0_W] <= seq_g0;
      cmp_cmd[CCMD_GROUPS_LSB+:CCMD_GROUPS_W] <= seq_groups;
      cmp_cmd[CCMD_WGT_SLOT_LSB] <= ctx_fc ? seq_wgt_ptr : seq_wgt_slot;
      cmp_cmd[CCMD_WGT_RELEASE_LSB] <= seq_g_multi || seq_rt_last;
      cmp_cmd[CCMD_OUT_SLOT_LSB+:CCMD_OUT_SLOT_W] <= seq_out_slot;
      cmp_cmd[CCMD_OUT_TICKET_LSB+:CCMD_OUT_TICKET_W] <= seq_out_ticket;
      cmp_cmd[CCMD_OUT_FIRST_LSB] <= out_first;
      cmp_cmd[CCMD_OUT_LAST_LSB] <= out_last;
      cmp_cmd[CCMD_OUT_ROW0_LSB+:CCMD_OUT_ROW0_W] <= ctx_cas_out ? 10'd0 : seq_st_row0;
      cmp_cmd[CCMD_LAYER_LAST_LSB] <= seq_rt_last && seq_gt_last;
    end
  end

  always @(posedge clk) begin
    if ((seq_state == S_ST_BUILD) && !seq_stop) begin
      wr_cmd <= {WCMD_W{1'b0}};
      wr_cmd[WCMD_KIND_LSB+:WCMD_KIND_W] <= WCMD_TILE;
      wr_cmd[WCMD_TAG_LSB+:WCMD_TAG_W] <= ctx_tag;
      wr_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W] <= seq_st_lo;
      wr_cmd[WCMD_SLOT_LSB+:WCMD_SLOT_W] <= seq_out_slot;
      wr_cmd[WCMD_TICKET_LSB+:WCMD_TICKET_W] <= seq_out_ticket;
      wr_cmd[WCMD_ROWS_LSB+:WCMD_ROWS_W] <= seq_st_rows;
      wr_cmd[WCMD_PIXELS_LSB+:WCMD_PIXELS_W] <= ctx_st_w;
      wr_cmd[WCMD_WPP_LSB+:WCMD_WPP_W] <= ctx_out_wpp;
      wr_cmd[WCMD_PITCH_LSB+:WCMD_PITCH_W] <= ctx_out_pitch;
      wr_cmd[WCMD_PIX_LSB+:WCMD_PIX_W] <= ctx_out_pix;
      wr_cmd[WCMD_NG_LSB+:WCMD_NG_W] <= ctx_out_ng;
      wr_cmd[WCMD_RW_LSB+:WCMD_RW_W] <= ctx_out_rw;
      wr_last <= seq_rt_last;
    end
  end

endmodule
