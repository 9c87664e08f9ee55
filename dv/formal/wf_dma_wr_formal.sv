// DMA write proof harness

module wf_dma_wr_formal (
    input wire        clk,
    input wire        cmd_try,
    input wire        cmd_status,
    input wire [ 3:0] cmd_tag,
    input wire [11:0] cmd_addr,
    input wire [ 1:0] cmd_slot,
    input wire [ 2:0] cmd_ticket,
    input wire [ 1:0] cmd_rows,
    input wire [ 1:0] cmd_pixels,
    input wire [ 1:0] cmd_wpp,
    input wire [ 3:0] cmd_pitch,
    input wire [ 2:0] cmd_pix,
    input wire [ 7:0] cmd_ng,
    input wire [ 7:0] cmd_rw,
    input wire [11:0] tok_act_use,
    input wire [ 3:0] tok_act_full,
    input wire        spad_ready,
    input wire        spad_try,
    input wire        aw_ready,
    input wire        w_ready,
    input wire        b_try,
    input wire [ 1:0] b_resp,
    input wire        rd_err_try,
    input wire [ 3:0] rd_err_tag
);

  `include "wf_params.vh"
  `include "wf_ctx.vh"

  localparam integer QUEUE = 16;

  // Start in reset, then run without flush or clear
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  wire rst_n = !formal_init;

  // Number tile stores in command order. The address carries the number in
  // bits 31:24, the kind in bit 23 and the tag in bits 22:19, so every burst
  // names its command.
  reg  [7:0] tiles_sent;
  wire [7:0] tile_next;
  wire [WCMD_W-1:0] cmd;
  assign cmd[WCMD_KIND_LSB+:WCMD_KIND_W]     = cmd_status ? WCMD_STATUS : WCMD_TILE;
  assign cmd[WCMD_TAG_LSB+:WCMD_TAG_W]       = cmd_tag;
  assign cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W]     = {tile_next, cmd_status, cmd_tag, 7'd0, cmd_addr[11:3], 3'd0};
  assign cmd[WCMD_SLOT_LSB+:WCMD_SLOT_W]     = cmd_slot;
  assign cmd[WCMD_TICKET_LSB+:WCMD_TICKET_W] = cmd_ticket;
  assign cmd[WCMD_ROWS_LSB+:WCMD_ROWS_W]     = {8'd0, cmd_rows};
  assign cmd[WCMD_PIXELS_LSB+:WCMD_PIXELS_W] = {8'd0, cmd_pixels};
  assign cmd[WCMD_WPP_LSB+:WCMD_WPP_W]       = {9'd0, cmd_wpp};
  assign cmd[WCMD_PITCH_LSB+:WCMD_PITCH_W]   = {8'd0, cmd_pitch};
  assign cmd[WCMD_PIX_LSB+:WCMD_PIX_W]       = {5'd0, cmd_pix};
  assign cmd[WCMD_NG_LSB+:WCMD_NG_W]         = cmd_ng;
  assign cmd[WCMD_RW_LSB+:WCMD_RW_W]         = cmd_rw;
  assign cmd[WCMD_DATA_LSB+:WCMD_DATA_W]     = {WCMD_DATA_W{1'b0}};

  // Send only tile stores, because status records now have their own channel
  always @(*) assume (!cmd_status);

  // Hold a command until it is taken
  reg              cmd_valid;
  reg [WCMD_W-1:0] cmd_held;
  reg              cmd_held_tile;
  wire             dma_wr_ready;
  wire             cmd_take = cmd_valid && dma_wr_ready;
  assign tile_next = tiles_sent + (cmd_take && cmd_held_tile);
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      tiles_sent <= 8'd0;
    end else begin
      if (!cmd_valid || dma_wr_ready) cmd_valid <= cmd_try;
      if (cmd_take && cmd_held_tile) tiles_sent <= tiles_sent + 8'd1;
    end
    if (!cmd_valid || dma_wr_ready) begin
      cmd_held      <= cmd;
      cmd_held_tile <= !cmd_status;
    end
  end

  // Scratchpad read port: data returns in order after a free delay, each word
  // carrying its number
  reg  [ 3:0] spad_inflight;
  reg  [11:0] spad_words;
  wire        dma_act_rd_valid;
  wire        spad_data_valid = spad_try && (spad_inflight != 4'd0);
  always @(posedge clk) begin
    if (!rst_n) begin
      spad_inflight <= 4'd0;
      spad_words    <= 12'd0;
    end else begin
      spad_inflight <= spad_inflight + (dma_act_rd_valid && spad_ready) - spad_data_valid;
      if (spad_data_valid) spad_words <= spad_words + 12'd1;
    end
  end

  // Number of the first word of each burst as the engine raises or drops it
  reg  [11:0] words_claimed;
  reg  [11:0] aw_first;
  always @(posedge clk) begin
    if (!rst_n) words_claimed <= 12'd0;
    else if (u_dut.pend_pop) words_claimed <= words_claimed + {7'd0, u_dut.pend_len};
    if (u_dut.aw_raise) aw_first <= words_claimed;
  end

  // AXI write slave: one response per burst once its address and last beat are in
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire awvalid;
  wire wlast;
  wire wvalid;
  wire bready;
  reg [4:0] slave_addressed;
  reg [4:0] slave_written;
  reg [4:0] slave_answered;
  wire aw_fire = awvalid && aw_ready;
  wire w_fire = wvalid && w_ready;
  wire bvalid = b_try && (slave_answered != slave_addressed) && (slave_answered != slave_written);
  wire b_fire = bvalid && bready;
  always @(posedge clk) begin
    if (!rst_n) begin
      slave_addressed <= 5'd0;
      slave_written   <= 5'd0;
      slave_answered  <= 5'd0;
    end else begin
      if (aw_fire) slave_addressed <= slave_addressed + 5'd1;
      if (w_fire && wlast) slave_written <= slave_written + 5'd1;
      if (b_fire) slave_answered <= slave_answered + 5'd1;
    end
  end

  wire        dma_wr_done;
  wire [ 7:0] dma_stores_done;
  wire        dma_wr_idle;
  wire [63:0] wdata;

  /* verilator lint_off PINCONNECTEMPTY */
  wf_dma_wr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_wr_valid          (cmd_valid),
      .cmd_wr_cmd            (cmd_held),
      .dma_wr_ready          (dma_wr_ready),
      .cmd_st_valid          (1'b0),
      .cmd_st_cmd            ({WCMD_W{1'b0}}),
      .dma_st_ready          (),
      .dma_wr_done           (dma_wr_done),
      .dma_wr_done_status    (),
      .dma_wr_done_err       (),
      .dma_wr_done_tag       (),
      .dma_wr_resp_err       (),
      .dma_wr_resp_tag       (),
      .dma_rd_resp_err       (rd_err_try),
      .dma_rd_resp_tag       (rd_err_tag),
      .cmd_flush             (1'b0),
      .cmd_clear             (1'b0),
      .dma_stores_done       (dma_stores_done),
      .dma_wr_idle           (dma_wr_idle),
      .tok_act_use           (tok_act_use),
      .tok_act_full          (tok_act_full),
      .tok_out_rows          ({SPAD_ACT_SLOTS * SPAD_ROWS_W{1'b0}}),
      .dma_act_release       (),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (),
      .dma_act_rd_addr       (),
      .spad_dma_rd_ready     (spad_ready),
      .spad_dma_rd_data_valid(spad_data_valid),
      .spad_dma_rd_data      ({52'd0, spad_words}),
      .awaddr                (awaddr),
      .awlen                 (awlen),
      .awvalid               (awvalid),
      .awready               (aw_ready),
      .wdata                 (wdata),
      .wlast                 (wlast),
      .wvalid                (wvalid),
      .wready                (w_ready),
      .bresp                 (b_resp),
      .bvalid                (bvalid),
      .bready                (bready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wf_dma_wr_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_take      (cmd_take),
      .awaddr        (awaddr),
      .awlen         (awlen),
      .awvalid       (awvalid),
      .awready       (aw_ready),
      .aw_first      (aw_first),
      .wdata         (wdata[11:0]),
      .wlast         (wlast),
      .wvalid        (wvalid),
      .wready        (w_ready),
      .bvalid        (bvalid),
      .bready        (bready),
      .bresp         (b_resp),
      .b_matched     (u_dut.bq_valid),
      .write_idle    (dma_wr_idle && !cmd_valid && !u_dut.wq_valid && !u_dut.seq_empty_done &&
                      !u_dut.pend_valid && !u_dut.wbuf_valid &&
                      (u_dut.u_seq.sq_state == 3'd0)),
      .done          (dma_wr_done),
      .stores_done   (dma_stores_done),
      .outstanding   (u_dut.wr_outst),
      .rd_err        (rd_err_try),
      .rd_err_tag    (rd_err_tag)
  );

endmodule
