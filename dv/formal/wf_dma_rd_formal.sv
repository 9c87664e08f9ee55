// DMA read proof harness

module wf_dma_rd_formal (
    input wire        clk,
    input wire        cmd_try,
    input wire [ 1:0] cmd_kind,
    input wire [ 3:0] cmd_tag,
    input wire [15:0] cmd_addr,
    input wire [ 1:0] cmd_slot,
    input wire [ 2:0] cmd_ticket,
    input wire [ 3:0] cmd_words,
    input wire [ 1:0] cmd_rows,
    input wire [ 1:0] cmd_pixels,
    input wire [ 1:0] cmd_wpp,
    input wire [ 5:0] cmd_pitch,
    input wire        cmd_s2,
    input wire [ 7:0] cmd_ng,
    input wire [ 7:0] cmd_rw,
    input wire        cmd_act16,
    input wire [ 7:0] cmd_fence,
    input wire        store_step,
    input wire [11:0] tok_act_use,
    input wire [ 3:0] tok_act_full,
    input wire [ 1:0] tok_wgt_full,
    input wire        act_ready,
    input wire [ 7:0] act_done_try,
    input wire        wgt_ready,
    input wire [ 3:0] wgt_done_try,
    input wire        ar_ready,
    input wire        r_try,
    input wire [ 1:0] r_resp,
    input wire        wr_err_try,
    input wire [ 3:0] wr_err_tag,
    input wire        track_en
);

  `include "wf_params.vh"
  `include "wf_ctx.vh"

  localparam integer QUEUE = 16;

  // Start in reset, then run without flush or clear
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  wire rst_n = !formal_init;

  // Build small read commands. The address carries the kind in bits 31:30, the
  // fence in bits 29:22 and the tag in bits 21:18, so every burst names its command.
  wire [RCMD_W-1:0] cmd;
  assign cmd[RCMD_KIND_LSB+:RCMD_KIND_W]     = cmd_kind;
  assign cmd[RCMD_TAG_LSB+:RCMD_TAG_W]       = cmd_tag;
  assign cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W]     = {cmd_kind, cmd_fence, cmd_tag, 2'd0, cmd_addr[15:3], 3'd0};
  assign cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W]     = cmd_slot;
  assign cmd[RCMD_TICKET_LSB+:RCMD_TICKET_W] = cmd_ticket;
  assign cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W]   = {10'd0, cmd_words};
  assign cmd[RCMD_ROWS_LSB+:RCMD_ROWS_W]     = {8'd0, cmd_rows};
  assign cmd[RCMD_PIXELS_LSB+:RCMD_PIXELS_W] = {8'd0, cmd_pixels};
  assign cmd[RCMD_WPP_LSB+:RCMD_WPP_W]       = {9'd0, cmd_wpp};
  assign cmd[RCMD_PITCH_LSB+:RCMD_PITCH_W]   = {6'd0, cmd_pitch};
  assign cmd[RCMD_S2_LSB]                    = cmd_s2;
  assign cmd[RCMD_NG_LSB+:RCMD_NG_W]         = cmd_ng;
  assign cmd[RCMD_RW_LSB+:RCMD_RW_W]         = cmd_rw;
  assign cmd[RCMD_ACT16_LSB]                 = cmd_act16;
  assign cmd[RCMD_FENCE_LSB+:RCMD_FENCE_W]   = cmd_fence;

  // Hold a command until it is taken
  reg             cmd_valid;
  reg [RCMD_W-1:0] cmd_held;
  wire            dma_rd_ready;
  always @(posedge clk) begin
    if (!rst_n) cmd_valid <= 1'b0;
    else if (!cmd_valid || dma_rd_ready) cmd_valid <= cmd_try;
    if (!cmd_valid || dma_rd_ready) cmd_held <= cmd;
  end
  always @(*) if (cmd_kind == RCMD_ACT) assume (cmd_words == 4'd0);

  // Count completed stores one at a time
  reg [7:0] stores_done;
  always @(posedge clk) begin
    if (!rst_n) stores_done <= 8'd0;
    else if (store_step) stores_done <= stores_done + 8'd1;
  end

  // Keep fences within the window the sequencer uses, at most 16 stores ahead
  wire [7:0] fence_ahead = cmd_fence - stores_done;
  always @(*) assume (fence_ahead <= 8'd16 || fence_ahead >= 8'd192);

  // Scratchpad write ports: each write reports done once, later
  reg [3:0] act_pending[0:7];
  reg [3:0] wgt_pending[0:3];
  wire [7:0] act_done;
  wire [3:0] wgt_done;
  wire dma_act_wr_valid;
  wire [2:0] dma_act_wr_bank;
  wire dma_wgt_wr_valid;
  wire [1:0] dma_wgt_wr_bank;
  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_act_bank
      assign act_done[bank] = act_done_try[bank] && (act_pending[bank] != 4'd0);
      always @(posedge clk) begin
        if (!rst_n) act_pending[bank] <= 4'd0;
        else
          act_pending[bank] <= act_pending[bank] + (dma_act_wr_valid && act_ready &&
                                                    dma_act_wr_bank == bank) - act_done[bank];
      end
    end
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_wgt_bank
      assign wgt_done[bank] = wgt_done_try[bank] && (wgt_pending[bank] != 4'd0);
      always @(posedge clk) begin
        if (!rst_n) wgt_pending[bank] <= 4'd0;
        else
          wgt_pending[bank] <= wgt_pending[bank] + (dma_wgt_wr_valid && wgt_ready &&
                                                    dma_wgt_wr_bank == bank) - wgt_done[bank];
      end
    end
  endgenerate

  // AXI read slave: bursts in order, each beat numbered and marked with its kind
  wire [31:0] araddr;
  wire [7:0] arlen;
  wire arvalid;
  wire rready;
  reg [3:0] slave_len[0:QUEUE-1];
  reg [1:0] slave_kind[0:QUEUE-1];
  reg [3:0] slave_tag[0:QUEUE-1];
  reg [3:0] slave_wr;
  reg [3:0] slave_rd;
  reg [4:0] slave_count;
  reg [3:0] slave_beat;
  reg [11:0] beats_sent;
  wire ar_fire = arvalid && ar_ready;
  wire rvalid = r_try && (slave_count != 5'd0);
  wire rlast = (slave_beat == slave_len[slave_rd]);
  wire r_fire = rvalid && rready;
  wire [63:0] rdata = {slave_kind[slave_rd], 50'd0, beats_sent};

  always @(posedge clk) begin
    if (!rst_n) begin
      slave_wr    <= 4'd0;
      slave_rd    <= 4'd0;
      slave_count <= 5'd0;
      slave_beat  <= 4'd0;
      beats_sent  <= 12'd0;
    end else begin
      if (ar_fire) begin
        slave_len[slave_wr]  <= arlen[3:0];
        slave_kind[slave_wr] <= araddr[31:30];
        slave_tag[slave_wr]  <= araddr[21:18];
        slave_wr             <= slave_wr + 4'd1;
      end
      if (r_fire) begin
        beats_sent <= beats_sent + 12'd1;
        slave_beat <= rlast ? 4'd0 : slave_beat + 4'd1;
        if (rlast) slave_rd <= slave_rd + 4'd1;
      end
      slave_count <= slave_count + ar_fire - (r_fire && rlast);
    end
  end

  // Error responses of this cycle: read beats of the bus and free write errors
  wire rd_err = r_fire && (r_resp != 2'b00);
  wire [3:0] rd_err_tag = slave_tag[slave_rd];

  wire [63:0] dma_act_wr_data;
  wire [63:0] dma_wgt_wr_data;
  wire dma_desc_valid;
  wire [255:0] dma_desc_data;
  wire dma_rd_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  wf_dma_rd u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_rd_valid         (cmd_valid),
      .cmd_rd_cmd           (cmd_held),
      .dma_rd_ready         (dma_rd_ready),
      .dma_desc_valid       (dma_desc_valid),
      .dma_desc_data        (dma_desc_data),
      .dma_rd_err           (),
      .dma_rd_err_tag       (),
      .dma_rd_resp_err      (),
      .dma_rd_resp_tag      (),
      .dma_wr_resp_err      (wr_err_try),
      .dma_wr_resp_tag      (wr_err_tag),
      .cmd_flush            (1'b0),
      .cmd_clear            (1'b0),
      .dma_stores_done      (stores_done),
      .dma_rd_idle          (dma_rd_idle),
      .tok_act_use          (tok_act_use),
      .tok_act_full         (tok_act_full),
      .tok_wgt_full         (tok_wgt_full),
      .dma_act_fill         (),
      .dma_act_row           (),
      .dma_wgt_fill         (),
      .dma_act_wr_valid     (dma_act_wr_valid),
      .dma_act_wr_bank      (dma_act_wr_bank),
      .dma_act_wr_addr      (),
      .dma_act_wr_data      (dma_act_wr_data),
      .spad_dma_act_wr_ready(act_ready),
      .spad_dma_act_wr_done (act_done),
      .dma_wgt_wr_valid     (dma_wgt_wr_valid),
      .dma_wgt_wr_bank      (dma_wgt_wr_bank),
      .dma_wgt_wr_addr      (),
      .dma_wgt_wr_data      (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready(wgt_ready),
      .spad_dma_wgt_wr_done (wgt_done),
      .araddr               (araddr),
      .arlen                (arlen),
      .arvalid              (arvalid),
      .arready              (ar_ready),
      .rdata                (rdata),
      .rresp                (r_resp),
      .rlast                (rlast),
      .rvalid               (rvalid),
      .rready               (rready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wf_dma_rd_props u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .araddr         (araddr),
      .arvalid        (arvalid),
      .arready        (ar_ready),
      .rdata          (rdata),
      .rvalid         (rvalid),
      .rready         (rready),
      .rlast          (rlast),
      .rbuf_room      (u_dut.rbuf_wr_ready),
      .read_idle      (dma_rd_idle && !cmd_valid && !u_dut.rq_valid &&
                       (u_dut.ag_state == 3'd0)),
      .stores_done    (stores_done),
      .act_fire       (dma_act_wr_valid && act_ready),
      .act_data       (dma_act_wr_data),
      .wgt_fire       (dma_wgt_wr_valid && wgt_ready),
      .wgt_data       (dma_wgt_wr_data),
      .desc_valid     (dma_desc_valid),
      .desc_data      (dma_desc_data),
      .outstanding    (u_dut.ag_outst),
      .rd_err         (rd_err),
      .rd_err_tag     (rd_err_tag),
      .wr_err         (wr_err_try),
      .wr_err_tag     (wr_err_tag),
      .track_en       (track_en)
  );

endmodule
