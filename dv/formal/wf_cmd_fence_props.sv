// Store fence properties

module wf_cmd_fence_props (
    clk,
    rst_n,
    rd_valid,
    rd_ready,
    rd_cmd,
    wr_valid,
    wr_ready,
    wr_cmd,
    stores_done,
    track_en
);

  `include "wf_params.vh"
  `include "wf_ctx.vh"

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire rd_ready;
  input wire [RCMD_W-1:0] rd_cmd;
  input wire wr_valid;
  input wire wr_ready;
  input wire [WCMD_W-1:0] wr_cmd;
  input wire [7:0] stores_done;
  input wire track_en;

  // Byte range of a store: rows of pixels of words
  wire [32:0] st_lo = {1'b0, wr_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W]};
  wire [9:0] st_rows = wr_cmd[WCMD_ROWS_LSB+:WCMD_ROWS_W];
  wire [9:0] st_pixels = wr_cmd[WCMD_PIXELS_LSB+:WCMD_PIXELS_W];
  wire [10:0] st_wpp = wr_cmd[WCMD_WPP_LSB+:WCMD_WPP_W];
  wire [11:0] st_pitch = wr_cmd[WCMD_PITCH_LSB+:WCMD_PITCH_W];
  wire [7:0] st_pix = wr_cmd[WCMD_PIX_LSB+:WCMD_PIX_W];
  wire st_empty = (st_rows == 10'd0) || (st_pixels == 10'd0) || (st_wpp == 11'd0);
  wire [9:0] st_rows_m1 = st_rows - 10'd1;
  wire [9:0] st_pixels_m1 = st_pixels - 10'd1;
  wire [21:0] st_row_words = st_rows_m1 * st_pitch;
  wire [17:0] st_pix_words = st_pixels_m1 * st_pix;
  wire [32:0] st_words = {11'd0, st_row_words} + {15'd0, st_pix_words} + {22'd0, st_wpp};
  wire [32:0] st_hi = st_lo + {st_words[29:0], 3'd0};

  // Byte range of a load: rows of contiguous words, or one run of words
  wire [1:0] ld_kind = rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W];
  wire ld_is_load = (ld_kind == RCMD_ACT) || (ld_kind == RCMD_FCIN);
  wire [32:0] ld_lo = {1'b0, rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W]};
  wire [9:0] ld_rows = rd_cmd[RCMD_ROWS_LSB+:RCMD_ROWS_W];
  wire [9:0] ld_pixels = rd_cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W];
  wire [10:0] ld_wpp = rd_cmd[RCMD_WPP_LSB+:RCMD_WPP_W];
  wire [11:0] ld_pitch = rd_cmd[RCMD_PITCH_LSB+:RCMD_PITCH_W];
  wire [13:0] ld_run = rd_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W];
  wire [7:0] ld_fence = rd_cmd[RCMD_FENCE_LSB+:RCMD_FENCE_W];
  wire ld_empty = (ld_kind == RCMD_ACT) ?
                  ((ld_rows == 10'd0) || (ld_pixels == 10'd0) || (ld_wpp == 11'd0)) :
                  (ld_run == 14'd0);
  wire [9:0] ld_rows_m1 = ld_rows - 10'd1;
  wire [21:0] ld_row_words = ld_rows_m1 * ld_pitch;
  wire [20:0] ld_run_words = ld_pixels * ld_wpp;
  wire [32:0] ld_words = (ld_kind == RCMD_ACT) ? {11'd0, ld_row_words} + {12'd0, ld_run_words} :
                                                 {19'd0, ld_run};
  wire [32:0] ld_hi = ld_lo + {ld_words[29:0], 3'd0};

  // Follow one store from its command
  reg props_tracking;
  reg [7:0] props_num;
  reg [32:0] props_lo;
  reg [32:0] props_hi;
  reg [7:0] props_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      props_tracking <= 1'b0;
      props_sent     <= 8'd0;
    end else if (wr_valid && wr_ready) begin
      props_sent <= props_sent + 8'd1;
      if (track_en && !props_tracking && !st_empty) begin
        props_tracking <= 1'b1;
        props_num      <= props_sent;
        props_lo       <= st_lo;
        props_hi       <= st_hi;
      end
    end
  end

  // A load that overlaps the followed store, while that store is not complete,
  // carries a fence that waits for it
  wire [7:0] fence_gap = ld_fence - (props_num + 8'd1);
  wire [7:0] done_gap = stores_done - (props_num + 8'd1);
  wire overlap = !ld_empty && (ld_lo < props_hi) && (props_lo < ld_hi);

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready && ld_is_load && props_tracking && overlap)
      assert (fence_gap < 8'h80 || done_gap < 8'h80);
  end

  // Reach a load behind an overlapping store that is not complete
  always @(posedge clk) begin
    if (rst_n) cover (rd_valid && rd_ready && ld_is_load && props_tracking && overlap &&
                      done_gap >= 8'h80);
  end

endmodule
