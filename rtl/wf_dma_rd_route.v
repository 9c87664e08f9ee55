// DMA read beat router

module wf_dma_rd_route (
    clk,
    rst_n,
    cmd_flush,
    cmd_clear,
    route_cmd_valid,
    route_cmd,
    route_cmd_pop,
    route_tag_valid,
    route_tag,
    route_tag_pop,
    rbuf_valid,
    rbuf_data,
    rbuf_pop,
    route_idle,
    dma_desc_valid,
    dma_desc_data,
    route_act_fill,
    route_act_row,
    route_wgt_fill,
    dma_act_wr_valid,
    dma_act_wr_bank,
    dma_act_wr_addr,
    dma_act_wr_data,
    spad_dma_act_wr_ready,
    spad_dma_act_wr_done,
    dma_wgt_wr_valid,
    dma_wgt_wr_bank,
    dma_wgt_wr_addr,
    dma_wgt_wr_data,
    spad_dma_wgt_wr_ready,
    spad_dma_wgt_wr_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cmd_flush;
  input wire cmd_clear;
  input wire route_cmd_valid;
  input wire [RCMD_W-1:0] route_cmd;
  output wire route_cmd_pop;
  input wire route_tag_valid;
  input wire [4:0] route_tag;
  output wire route_tag_pop;
  input wire rbuf_valid;
  input wire [AXI_DATA_W-1:0] rbuf_data;
  output wire rbuf_pop;
  output wire route_idle;
  output reg dma_desc_valid;
  output reg [4*AXI_DATA_W-1:0] dma_desc_data;
  output reg [SPAD_ACT_SLOTS-1:0] route_act_fill;
  output reg [SPAD_ACT_SLOTS-1:0] route_act_row;
  output reg [SPAD_WGT_SLOTS-1:0] route_wgt_fill;
  output wire dma_act_wr_valid;
  output wire [2:0] dma_act_wr_bank;
  output wire [SPAD_ACT_AW-1:0] dma_act_wr_addr;
  output wire [SPAD_WORD_W-1:0] dma_act_wr_data;
  input wire spad_dma_act_wr_ready;
  input wire [SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  output wire dma_wgt_wr_valid;
  output wire [1:0] dma_wgt_wr_bank;
  output wire [SPAD_WGT_AW-1:0] dma_wgt_wr_addr;
  output wire [SPAD_WORD_W-1:0] dma_wgt_wr_data;
  input wire spad_dma_wgt_wr_ready;
  input wire [SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;

  localparam integer CNT_W = 4;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  // Head command fields
  wire [1:0] rt_kind = route_cmd[RCMD_KIND_LSB+:RCMD_KIND_W];
  wire [RCMD_SLOT_W-1:0] rt_slot = route_cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W];
  wire [RCMD_PIXELS_W-1:0] rt_pixels = route_cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W];
  wire [RCMD_WPP_W-1:0] rt_wpp = route_cmd[RCMD_WPP_LSB+:RCMD_WPP_W];
  wire rt_s2 = route_cmd[RCMD_S2_LSB];
  wire [RCMD_NG_W-1:0] rt_ng = route_cmd[RCMD_NG_LSB+:RCMD_NG_W];
  wire [RCMD_RW_W-1:0] rt_rw = route_cmd[RCMD_RW_LSB+:RCMD_RW_W];
  wire rt_act16 = route_cmd[RCMD_ACT16_LSB];
  wire rt_is_desc = (rt_kind == RCMD_DESC);
  wire rt_is_wgt = (rt_kind == RCMD_WGT);
  wire rt_is_act = (rt_kind == RCMD_ACT);
  wire rt_tag_last = route_tag[4];
  wire [3:0] rt_tag_len_m1 = route_tag[3:0];

  // Walk state of the head command
  reg rt_init;
  reg [3:0] rt_beat;
  reg [RCMD_WORDS_W-1:0] rt_idx;
  reg [RCMD_PIXELS_W-1:0] rt_x;
  reg [RCMD_WPP_W-1:0] rt_w;
  reg [SPAD_ACT_AW-1:0] rt_woff;
  reg [SPAD_ACT_AW-1:0] rt_row_base;
  reg [RCMD_WPP_W-1:0] rt_wpp_m1;
  reg [RCMD_PIXELS_W-1:0] rt_pix_m1;
  reg [1:0] rt_desc_beat;

  // Scratchpad write register
  reg out_valid;
  reg out_wgt;
  reg out_last;
  reg out_row_end;
  reg [RCMD_SLOT_W-1:0] out_slot;
  reg [2:0] out_bank;
  reg [SPAD_ACT_AW-1:0] out_addr;
  reg [SPAD_WORD_W-1:0] out_data;

  // Fill trackers
  reg [CNT_W-1:0] act_outst[0:SPAD_ACT_BANKS-1];
  reg [CNT_W-1:0] act_pend[0:SPAD_ACT_BANKS-1];
  reg [CNT_W-1:0] wgt_outst[0:SPAD_WGT_BANKS-1];
  reg [CNT_W-1:0] wgt_pend[0:SPAD_WGT_BANKS-1];
  reg act_armed;
  reg act_trk_fill;
  reg act_trk_row;
  reg wgt_armed;
  reg [RCMD_SLOT_W-1:0] act_trk_slot;
  reg wgt_trk_slot;

  // Hold the last write of a command or of an input row while the previous fill or
  // row of that kind is still counting, so that one tracker per kind is enough.
  wire act_mark = out_last || out_row_end;
  wire act_hold = act_mark && act_armed;
  wire wgt_hold = out_last && wgt_armed;

  assign dma_act_wr_valid = out_valid && !out_wgt && !act_hold;
  assign dma_act_wr_bank  = out_bank;
  assign dma_act_wr_addr  = out_addr;
  assign dma_act_wr_data  = out_data;
  assign dma_wgt_wr_valid = out_valid && out_wgt && !wgt_hold;
  assign dma_wgt_wr_bank  = out_bank[1:0];
  assign dma_wgt_wr_addr  = out_addr;
  assign dma_wgt_wr_data  = out_data;

  wire act_fire = dma_act_wr_valid && spad_dma_act_wr_ready;
  wire wgt_fire = dma_wgt_wr_valid && spad_dma_wgt_wr_ready;
  wire out_fire = act_fire || wgt_fire;
  wire out_free = !out_valid || out_fire;

  // Pop one beat when its destination can take it
  // During a flush beats are dropped, but a word already presented to the
  // scratchpad stays until it is taken because its valid is already high.
  wire beat_ready = !rt_init && route_cmd_valid && route_tag_valid && rbuf_valid;
  wire take = beat_ready && (cmd_flush || rt_is_desc || out_free);
  wire burst_end = (rt_beat == rt_tag_len_m1);
  wire cmd_end = take && burst_end && rt_tag_last;
  wire word_take = take && !cmd_flush && !rt_is_desc;

  assign rbuf_pop      = take;
  assign route_tag_pop = take && burst_end;
  assign route_cmd_pop = cmd_end;

  // Map the word to its bank and address
  wire [2:0] act_bank = (rt_s2 ? rt_x[3:1] : rt_x[2:0]) + rt_w[2:0];
  wire [SPAD_ACT_AW-1:0] act_cell = rt_s2 ? {3'd0, rt_x[9:4], rt_x[0]} : {3'd0, rt_x[9:3]};
  wire [SPAD_ACT_AW-1:0] fc_cell = rt_act16 ? {rt_idx[12:5], rt_idx[1:0]} :
                                              {rt_idx[12:4], rt_idx[0]};
  wire [2:0] fc_bank = rt_act16 ? rt_idx[4:2] : rt_idx[3:1];
  wire [2:0] map_bank = rt_is_wgt ? {1'b0, rt_idx[1:0]} : (rt_is_act ? act_bank : fc_bank);
  wire [SPAD_ACT_AW-1:0] map_addr = rt_is_wgt ? {rt_slot[0], rt_idx[10:2]} :
                                    (rt_is_act ? rt_row_base + rt_woff + act_cell :
                                                 rt_row_base + fc_cell);

  wire w_last = (rt_w == rt_wpp_m1);
  wire x_last = (rt_x == rt_pix_m1);

  // Walk the head command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_init      <= 1'b1;
      rt_beat      <= 4'd0;
      rt_idx       <= {RCMD_WORDS_W{1'b0}};
      rt_x         <= {RCMD_PIXELS_W{1'b0}};
      rt_w         <= {RCMD_WPP_W{1'b0}};
      rt_woff      <= {SPAD_ACT_AW{1'b0}};
      rt_row_base  <= {SPAD_ACT_AW{1'b0}};
      rt_wpp_m1    <= {RCMD_WPP_W{1'b0}};
      rt_pix_m1    <= {RCMD_PIXELS_W{1'b0}};
      rt_desc_beat <= 2'd0;
    end else if (cmd_clear) begin
      rt_init      <= 1'b1;
      rt_beat      <= 4'd0;
      rt_desc_beat <= 2'd0;
    end else begin
      if (rt_init && route_cmd_valid) begin
        rt_init     <= 1'b0;
        rt_idx      <= {RCMD_WORDS_W{1'b0}};
        rt_x        <= {RCMD_PIXELS_W{1'b0}};
        rt_w        <= {RCMD_WPP_W{1'b0}};
        rt_woff     <= {SPAD_ACT_AW{1'b0}};
        rt_row_base <= {1'b0, rt_slot, 7'd0} + {2'b00, rt_slot, 6'd0};
        rt_wpp_m1   <= rt_wpp - {{(RCMD_WPP_W - 1) {1'b0}}, 1'b1};
        rt_pix_m1   <= rt_pixels - {{(RCMD_PIXELS_W - 1) {1'b0}}, 1'b1};
      end

      if (take) rt_beat <= burst_end ? 4'd0 : rt_beat + 4'd1;
      if (cmd_end) rt_init <= 1'b1;

      if (word_take) begin
        rt_idx <= rt_idx + {{(RCMD_WORDS_W - 1) {1'b0}}, 1'b1};
        if (!w_last) begin
          rt_w    <= rt_w + {{(RCMD_WPP_W - 1) {1'b0}}, 1'b1};
          rt_woff <= rt_woff + {2'b00, rt_ng};
        end else begin
          rt_w    <= {RCMD_WPP_W{1'b0}};
          rt_woff <= {SPAD_ACT_AW{1'b0}};
          if (x_last) begin
            rt_x        <= {RCMD_PIXELS_W{1'b0}};
            rt_row_base <= rt_row_base + {2'b00, rt_rw};
          end else begin
            rt_x <= rt_x + {{(RCMD_PIXELS_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      if (take && rt_is_desc) rt_desc_beat <= cmd_end ? 2'd0 : rt_desc_beat + 2'd1;
    end
  end

  // Collect descriptor beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_desc_valid <= 1'b0;
      dma_desc_data  <= {4 * AXI_DATA_W{1'b0}};
    end else begin
      dma_desc_valid <= cmd_end && rt_is_desc && !cmd_flush && !cmd_clear;
      if (take && rt_is_desc) dma_desc_data[rt_desc_beat*AXI_DATA_W+:AXI_DATA_W] <= rbuf_data;
    end
  end

  // Load the scratchpad write register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_wgt <= 1'b0;
      out_last <= 1'b0;
      out_row_end <= 1'b0;
      out_slot <= {RCMD_SLOT_W{1'b0}};
      out_bank <= 3'd0;
      out_addr <= {SPAD_ACT_AW{1'b0}};
    end else if (cmd_clear) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= word_take;
      if (word_take) begin
        out_wgt <= rt_is_wgt;
        out_last <= cmd_end;
        out_row_end <= rt_is_act && w_last && x_last;
        out_slot <= rt_slot;
        out_bank <= map_bank;
        out_addr <= map_addr;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free && word_take) out_data <= rbuf_data;
  end

  // Track writes per bank and pulse fill after the last done
  reg                 act_all_zero;
  reg                 wgt_all_zero;
  reg     [CNT_W-1:0] act_outst_next[0:SPAD_ACT_BANKS-1];
  reg     [CNT_W-1:0] act_pend_next [0:SPAD_ACT_BANKS-1];
  reg     [CNT_W-1:0] wgt_outst_next[0:SPAD_WGT_BANKS-1];
  reg     [CNT_W-1:0] wgt_pend_next [0:SPAD_WGT_BANKS-1];
  reg                 outst_zero;
  integer             b;

  always @(*) begin
    act_all_zero = 1'b1;
    wgt_all_zero = 1'b1;
    outst_zero   = 1'b1;
    for (b = 0; b < SPAD_ACT_BANKS; b = b + 1) begin
      act_outst_next[b] = act_outst[b] +
                          ((act_fire && (out_bank == b[2:0])) ? CNT_ONE : {CNT_W{1'b0}}) -
                          (spad_dma_act_wr_done[b] ? CNT_ONE : {CNT_W{1'b0}});
      act_pend_next[b] = act_pend[b] -
                         ((spad_dma_act_wr_done[b] && (act_pend[b] != {CNT_W{1'b0}})) ?
                          CNT_ONE : {CNT_W{1'b0}});
      if (act_pend_next[b] != {CNT_W{1'b0}}) act_all_zero = 1'b0;
      if (act_outst[b] != {CNT_W{1'b0}}) outst_zero = 1'b0;
    end
    for (b = 0; b < SPAD_WGT_BANKS; b = b + 1) begin
      wgt_outst_next[b] = wgt_outst[b] +
                          ((wgt_fire && (out_bank[1:0] == b[1:0])) ? CNT_ONE : {CNT_W{1'b0}}) -
                          (spad_dma_wgt_wr_done[b] ? CNT_ONE : {CNT_W{1'b0}});
      wgt_pend_next[b] = wgt_pend[b] -
                         ((spad_dma_wgt_wr_done[b] && (wgt_pend[b] != {CNT_W{1'b0}})) ?
                          CNT_ONE : {CNT_W{1'b0}});
      if (wgt_pend_next[b] != {CNT_W{1'b0}}) wgt_all_zero = 1'b0;
      if (wgt_outst[b] != {CNT_W{1'b0}}) outst_zero = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < SPAD_ACT_BANKS; b = b + 1) begin
        act_outst[b] <= {CNT_W{1'b0}};
        act_pend[b]  <= {CNT_W{1'b0}};
      end
      for (b = 0; b < SPAD_WGT_BANKS; b = b + 1) begin
        wgt_outst[b] <= {CNT_W{1'b0}};
        wgt_pend[b]  <= {CNT_W{1'b0}};
      end
      act_armed      <= 1'b0;
      act_trk_fill   <= 1'b0;
      act_trk_row    <= 1'b0;
      wgt_armed      <= 1'b0;
      act_trk_slot   <= {RCMD_SLOT_W{1'b0}};
      wgt_trk_slot   <= 1'b0;
      route_act_fill <= {SPAD_ACT_SLOTS{1'b0}};
      route_act_row  <= {SPAD_ACT_SLOTS{1'b0}};
      route_wgt_fill <= {SPAD_WGT_SLOTS{1'b0}};
    end else if (cmd_clear) begin
      for (b = 0; b < SPAD_ACT_BANKS; b = b + 1) begin
        act_outst[b] <= {CNT_W{1'b0}};
        act_pend[b]  <= {CNT_W{1'b0}};
      end
      for (b = 0; b < SPAD_WGT_BANKS; b = b + 1) begin
        wgt_outst[b] <= {CNT_W{1'b0}};
        wgt_pend[b]  <= {CNT_W{1'b0}};
      end
      act_armed      <= 1'b0;
      act_trk_fill   <= 1'b0;
      act_trk_row    <= 1'b0;
      wgt_armed      <= 1'b0;
      route_act_fill <= {SPAD_ACT_SLOTS{1'b0}};
      route_act_row  <= {SPAD_ACT_SLOTS{1'b0}};
      route_wgt_fill <= {SPAD_WGT_SLOTS{1'b0}};
    end else begin
      route_act_fill <= {SPAD_ACT_SLOTS{1'b0}};
      route_act_row  <= {SPAD_ACT_SLOTS{1'b0}};
      route_wgt_fill <= {SPAD_WGT_SLOTS{1'b0}};

      // Snapshot every bank count at the last write of a command
      for (b = 0; b < SPAD_ACT_BANKS; b = b + 1) begin
        act_outst[b] <= act_outst_next[b];
        act_pend[b]  <= (act_fire && act_mark) ? act_outst_next[b] : act_pend_next[b];
      end
      for (b = 0; b < SPAD_WGT_BANKS; b = b + 1) begin
        wgt_outst[b] <= wgt_outst_next[b];
        wgt_pend[b]  <= (wgt_fire && out_last) ? wgt_outst_next[b] : wgt_pend_next[b];
      end

      // Publish an input row, and the fill with the last one, once its writes are done
      if (act_fire && act_mark) begin
        act_armed    <= 1'b1;
        act_trk_fill <= out_last;
        act_trk_row  <= out_row_end;
        act_trk_slot <= out_slot;
      end else if (act_armed && act_all_zero) begin
        act_armed                    <= 1'b0;
        route_act_fill[act_trk_slot] <= act_trk_fill;
        route_act_row[act_trk_slot]  <= act_trk_row;
      end

      if (wgt_fire && out_last) begin
        wgt_armed    <= 1'b1;
        wgt_trk_slot <= out_slot[0];
      end else if (wgt_armed && wgt_all_zero) begin
        wgt_armed                    <= 1'b0;
        route_wgt_fill[wgt_trk_slot] <= 1'b1;
      end
    end
  end

  assign route_idle = !out_valid && outst_zero;

endmodule
