// Store fence checker

module wf_cmd_fence_chk #(
    parameter int RCMD_BITS = 1,
    parameter int WCMD_BITS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clr,
    input logic                 rd_valid,
    input logic                 rd_ready,
    input logic [RCMD_BITS-1:0] rd_cmd,
    input logic                 wr_valid,
    input logic                 wr_ready,
    input logic [WCMD_BITS-1:0] wr_cmd,
    input logic [          7:0] stores_done
);

  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"

  localparam int TABLE = 32;

  typedef struct packed {
    logic [7:0]  num;
    logic [32:0] lo;
    logic [32:0] hi;
  } chk_store_t;

  // Byte range of a store: rows of pixels of words
  wire [32:0] st_lo = {1'b0, wr_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W]};
  wire [32:0] st_rows = 33'(wr_cmd[WCMD_ROWS_LSB+:WCMD_ROWS_W]);
  wire [32:0] st_pixels = 33'(wr_cmd[WCMD_PIXELS_LSB+:WCMD_PIXELS_W]);
  wire [32:0] st_wpp = 33'(wr_cmd[WCMD_WPP_LSB+:WCMD_WPP_W]);
  wire [32:0] st_pitch = 33'(wr_cmd[WCMD_PITCH_LSB+:WCMD_PITCH_W]);
  wire [32:0] st_pix = 33'(wr_cmd[WCMD_PIX_LSB+:WCMD_PIX_W]);
  wire st_tile = (wr_cmd[WCMD_KIND_LSB+:WCMD_KIND_W] == WCMD_TILE);
  wire st_empty = (st_rows == 0) || (st_pixels == 0) || (st_wpp == 0);
  wire [32:0] st_hi = st_lo + (((st_rows - 1) * st_pitch + (st_pixels - 1) * st_pix + st_wpp) << 3);

  // Byte range of a load: rows of contiguous words, or one run of words
  wire [1:0] ld_kind = rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W];
  wire ld_act = (ld_kind == RCMD_ACT);
  wire ld_load = ld_act || (ld_kind == RCMD_FCIN);
  wire [32:0] ld_lo = {1'b0, rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W]};
  wire [32:0] ld_rows = 33'(rd_cmd[RCMD_ROWS_LSB+:RCMD_ROWS_W]);
  wire [32:0] ld_pixels = 33'(rd_cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W]);
  wire [32:0] ld_wpp = 33'(rd_cmd[RCMD_WPP_LSB+:RCMD_WPP_W]);
  wire [32:0] ld_pitch = 33'(rd_cmd[RCMD_PITCH_LSB+:RCMD_PITCH_W]);
  wire [32:0] ld_run = 33'(rd_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W]);
  wire [7:0] ld_fence = rd_cmd[RCMD_FENCE_LSB+:RCMD_FENCE_W];
  wire ld_empty = ld_act ? ((ld_rows == 0) || (ld_pixels == 0) || (ld_wpp == 0)) : (ld_run == 0);
  wire [32:0] ld_hi = ld_lo + ((ld_act ? (ld_rows - 1) * ld_pitch + ld_pixels * ld_wpp : ld_run) << 3);

  // Keep the recent tile stores with their numbers
  chk_store_t chk_stores[$];
  logic [7:0] chk_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clr) begin
      chk_stores.delete();
      chk_sent <= 8'd0;
    end else if (wr_valid && wr_ready && st_tile) begin
      chk_sent <= chk_sent + 8'd1;
      if (!st_empty) chk_stores.push_back('{num: chk_sent, lo: st_lo, hi: st_hi});
      if (chk_stores.size() == TABLE) void'(chk_stores.pop_front());
    end
  end

  // Find an overlapping store that is not complete and that the fence does not cover
  logic [7:0] chk_missed;
  logic       chk_miss;

  always_comb begin
    logic [7:0] fence_gap;
    logic [7:0] done_gap;
    chk_miss   = 1'b0;
    chk_missed = 8'd0;
    for (int entry = 0; entry < chk_stores.size(); entry++) begin
      fence_gap = ld_fence - (chk_stores[entry].num + 8'd1);
      done_gap  = stores_done - (chk_stores[entry].num + 8'd1);
      if (!ld_empty && ld_lo < chk_stores[entry].hi && chk_stores[entry].lo < ld_hi &&
          fence_gap[7] && done_gap[7]) begin
        chk_miss   = 1'b1;
        chk_missed = chk_stores[entry].num;
      end
    end
  end

  // A load never passes an earlier overlapping store that lacks its response
  a_fence :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
                   rd_valid && rd_ready && ld_load |-> !chk_miss)
  else $error("load with fence %0d passes overlapping store %0d", ld_fence, chk_missed);

endmodule

bind wf_cmd_seq wf_cmd_fence_chk #(
    .RCMD_BITS(RCMD_W),
    .WCMD_BITS(WCMD_W)
) u_wf_cmd_fence_chk (.*);
