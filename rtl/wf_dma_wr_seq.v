// DMA store sequencer

module wf_dma_wr_seq (
    clk,
    rst_n,
    cmd_flush,
    cmd_clear,
    dma_stop_valid,
    dma_stop_tag,
    wq_valid,
    wq_cmd,
    wq_pop,
    st_valid,
    st_cmd,
    st_pop,
    tok_act_use,
    tok_act_full,
    tok_out_rows,
    dma_act_release,
    dma_act_rd_valid,
    dma_act_rd_bank,
    dma_act_rd_addr,
    spad_dma_rd_ready,
    spad_dma_rd_data_valid,
    spad_dma_rd_data,
    seq_push,
    seq_push_data,
    wbuf_room,
    seq_reserve,
    seq_burst_valid,
    seq_burst,
    seq_burst_ready,
    wr_quiet,
    seq_empty_done,
    seq_empty_tag,
    seq_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEQ_BURST_W = AXI_ADDR_W + 4 + 1 + WCMD_TAG_W + 1;

  input wire clk;
  input wire rst_n;
  input wire cmd_flush;
  input wire cmd_clear;
  input wire dma_stop_valid;
  input wire [WCMD_TAG_W-1:0] dma_stop_tag;
  input wire wq_valid;
  // Stores leave the kind and data fields unused, status records the layout fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WCMD_W-1:0] wq_cmd;
  output wire wq_pop;
  input wire st_valid;
  input wire [WCMD_W-1:0] st_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire st_pop;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  output reg [SPAD_ACT_SLOTS-1:0] dma_act_release;
  output wire dma_act_rd_valid;
  output wire [2:0] dma_act_rd_bank;
  output wire [SPAD_ACT_AW-1:0] dma_act_rd_addr;
  input wire spad_dma_rd_ready;
  input wire spad_dma_rd_data_valid;
  input wire [SPAD_WORD_W-1:0] spad_dma_rd_data;
  output wire seq_push;
  output wire [AXI_DATA_W-1:0] seq_push_data;
  input wire wbuf_room;
  output wire seq_reserve;
  output wire seq_burst_valid;
  output wire [SEQ_BURST_W-1:0] seq_burst;
  input wire seq_burst_ready;
  input wire wr_quiet;
  output reg seq_empty_done;
  output reg [WCMD_TAG_W-1:0] seq_empty_tag;
  output wire seq_idle;

  localparam integer INFL_W = 4;
  localparam [INFL_W-1:0] INFL_ONE = 1;
  localparam [1:0] STATUS_LAST_WORD = 2'd3;
  localparam [3:0] STATUS_LEN_M1 = 4'd3;

  localparam [2:0] SQ_IDLE = 3'd0;
  localparam [2:0] SQ_WAIT = 3'd1;
  localparam [2:0] SQ_RUN = 3'd2;
  localparam [2:0] SQ_DRAIN = 3'd3;
  localparam [2:0] SQ_QUIET = 3'd4;

  reg [2:0] sq_state;
  reg [WCMD_TAG_W-1:0] sq_tag;
  reg [WCMD_SLOT_W-1:0] sq_slot;
  reg [WCMD_TICKET_W-1:0] sq_ticket;
  reg [WCMD_NG_W-1:0] sq_ng;
  reg [WCMD_RW_W-1:0] sq_rw;
  reg [AXI_ADDR_W-1:0] sq_pix8;
  reg [AXI_ADDR_W-1:0] sq_pitch8;
  reg [WCMD_WPP_W-1:0] sq_wpp_m1;
  reg [WCMD_PIXELS_W-1:0] sq_pix_m1;
  reg [WCMD_ROWS_W-1:0] sq_rows_m1;
  reg sq_contig;
  reg sq_empty;
  reg [SPAD_ROWS_W-1:0] sq_ready_rows;
  reg sq_full;

  // Walk counters
  reg [WCMD_WPP_W-1:0] sq_w;
  reg [WCMD_PIXELS_W-1:0] sq_x;
  reg [WCMD_ROWS_W-1:0] sq_r;
  reg [SPAD_ACT_AW-1:0] sq_woff;
  reg [SPAD_ACT_AW-1:0] sq_row_base;
  reg [AXI_ADDR_W-1:0] sq_soc_word;
  reg [AXI_ADDR_W-1:0] sq_soc_pix;
  reg [AXI_ADDR_W-1:0] sq_soc_row;
  reg [3:0] sq_beat;
  reg [AXI_ADDR_W-1:0] sq_burst_addr;

  // Scratchpad read request register
  reg req_valid;
  reg [2:0] req_bank;
  reg [SPAD_ACT_AW-1:0] req_addr;
  reg [INFL_W-1:0] sq_inflight;

  // Status record in progress
  reg st_busy;
  reg [1:0] st_word;
  reg [WCMD_TAG_W-1:0] st_tag;
  reg [AXI_ADDR_W-1:0] st_addr;
  reg [WCMD_DATA_W-1:0] st_data;

  wire [SPAD_TICKET_W-1:0] sq_use = tok_act_use[sq_slot*SPAD_TICKET_W+:SPAD_TICKET_W];
  wire sq_tok_ok = (sq_use == sq_ticket) && (tok_act_full[sq_slot] || !sq_empty);
  wire req_fire = req_valid && spad_dma_rd_ready;
  wire req_free = !req_valid || req_fire;
  wire sq_reads_done = !req_valid && (sq_inflight == {INFL_W{1'b0}});

  // A store of the failing layer or a later one is abandoned at its next burst
  // boundary, because its rows may never complete
  wire [WCMD_TAG_W-1:0] sq_stop_gap = sq_tag - dma_stop_tag;
  wire sq_stop = dma_stop_valid && !sq_stop_gap[WCMD_TAG_W-1];

  // Word position flags
  wire w_last = (sq_w == sq_wpp_m1);
  wire x_last = (sq_x == sq_pix_m1);
  wire r_last = (sq_r == sq_rows_m1);
  wire run_end = w_last && (!sq_contig || x_last);
  wire cmd_last = w_last && x_last && r_last;
  wire page_end = (sq_soc_word[11:3] == 9'h1ff);
  wire burst_end = (sq_beat == 4'hf) || page_end || run_end;

  // Read a row once the post-processor has completed it
  // A burst never crosses a row, so the check only holds a burst start. The
  // last row also waits for the fill, so that the tile's write responses, which
  // complete the layer, never come before its last pass.
  wire sq_row_ok = sq_full ||
      (!r_last && ({{(WCMD_ROWS_W - SPAD_ROWS_W) {1'b0}}, sq_ready_rows} > sq_r));

  // Take a status record between store bursts, once the last store word is buffered,
  // so that its words never land inside a store burst in the data buffer
  wire st_take = st_valid && !st_busy && !cmd_flush && sq_reads_done &&
                 ((sq_state != SQ_RUN) || (sq_beat == 4'd0));
  wire st_gen = st_busy && !cmd_flush && wbuf_room && seq_burst_ready;
  wire st_end = (st_word == STATUS_LAST_WORD);

  // Generate one store word when the buffer, the burst queue and the read port allow.
  // A waiting status record stops the store at its next burst boundary, so that the
  // store's reads drain and the record is not starved.
  wire st_wait = st_valid && (sq_beat == 4'd0);
  wire gen = (sq_state == SQ_RUN) && !cmd_flush && wbuf_room && seq_burst_ready && req_free &&
             !st_busy && !st_wait && ((sq_beat != 4'd0) || (sq_row_ok && !sq_stop));

  assign wq_pop = (sq_state == SQ_IDLE) && wq_valid && !cmd_flush;
  assign st_pop = st_take;
  assign seq_reserve = gen || st_gen;

  assign seq_burst_valid = (gen && burst_end) || (st_gen && st_end);
  assign seq_burst = st_busy ? {st_addr, STATUS_LEN_M1, 1'b1, st_tag, 1'b0} : {
    (sq_beat == 4'd0) ? sq_soc_word : sq_burst_addr, sq_beat, cmd_last, sq_tag, 1'b1
  };

  assign seq_push = st_gen || spad_dma_rd_data_valid;
  assign seq_push_data = spad_dma_rd_data_valid ? spad_dma_rd_data :
                                                  st_data[st_word*AXI_DATA_W+:AXI_DATA_W];

  assign dma_act_rd_valid = req_valid;
  assign dma_act_rd_bank = req_bank;
  assign dma_act_rd_addr = req_addr;

  // A record cut off by a flush stays busy until the clear, so it does not hold
  // idle. A flush can meet a record of a stopped layer waiting for room.
  assign seq_idle = sq_reads_done && (!st_busy || cmd_flush);

  // Sample the completed rows and fill of the store's slot
  // Both only grow until this store releases the slot, so a value one cycle
  // old never lets a row through early.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_ready_rows <= {SPAD_ROWS_W{1'b0}};
      sq_full       <= 1'b0;
    end else if (cmd_clear) begin
      sq_ready_rows <= {SPAD_ROWS_W{1'b0}};
      sq_full       <= 1'b0;
    end else begin
      sq_ready_rows <= tok_out_rows[sq_slot*SPAD_ROWS_W+:SPAD_ROWS_W];
      sq_full       <= tok_act_full[sq_slot];
    end
  end

  // Status record words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_busy <= 1'b0;
      st_word <= 2'd0;
      st_tag  <= {WCMD_TAG_W{1'b0}};
      st_addr <= {AXI_ADDR_W{1'b0}};
    end else if (cmd_clear) begin
      st_busy <= 1'b0;
      st_word <= 2'd0;
    end else begin
      if (st_take) begin
        st_busy <= 1'b1;
        st_word <= 2'd0;
        st_tag  <= st_cmd[WCMD_TAG_LSB+:WCMD_TAG_W];
        st_addr <= st_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W];
      end else if (st_gen) begin
        st_word <= st_word + 2'd1;
        if (st_end) st_busy <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (st_take) st_data <= st_cmd[WCMD_DATA_LSB+:WCMD_DATA_W];
  end

  // Sequence commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state        <= SQ_IDLE;
      sq_tag          <= {WCMD_TAG_W{1'b0}};
      sq_slot         <= {WCMD_SLOT_W{1'b0}};
      sq_ticket       <= {WCMD_TICKET_W{1'b0}};
      sq_ng           <= {WCMD_NG_W{1'b0}};
      sq_rw           <= {WCMD_RW_W{1'b0}};
      sq_pix8         <= {AXI_ADDR_W{1'b0}};
      sq_pitch8       <= {AXI_ADDR_W{1'b0}};
      sq_wpp_m1       <= {WCMD_WPP_W{1'b0}};
      sq_pix_m1       <= {WCMD_PIXELS_W{1'b0}};
      sq_rows_m1      <= {WCMD_ROWS_W{1'b0}};
      sq_contig       <= 1'b0;
      sq_empty        <= 1'b0;
      sq_w            <= {WCMD_WPP_W{1'b0}};
      sq_x            <= {WCMD_PIXELS_W{1'b0}};
      sq_r            <= {WCMD_ROWS_W{1'b0}};
      sq_woff         <= {SPAD_ACT_AW{1'b0}};
      sq_row_base     <= {SPAD_ACT_AW{1'b0}};
      sq_soc_word     <= {AXI_ADDR_W{1'b0}};
      sq_soc_pix      <= {AXI_ADDR_W{1'b0}};
      sq_soc_row      <= {AXI_ADDR_W{1'b0}};
      sq_beat         <= 4'd0;
      sq_burst_addr   <= {AXI_ADDR_W{1'b0}};
      dma_act_release <= {SPAD_ACT_SLOTS{1'b0}};
      seq_empty_done  <= 1'b0;
      seq_empty_tag   <= {WCMD_TAG_W{1'b0}};
    end else if (cmd_clear) begin
      sq_state        <= SQ_IDLE;
      sq_beat         <= 4'd0;
      dma_act_release <= {SPAD_ACT_SLOTS{1'b0}};
      seq_empty_done  <= 1'b0;
    end else begin
      dma_act_release <= {SPAD_ACT_SLOTS{1'b0}};
      seq_empty_done  <= 1'b0;

      case (sq_state)
        // Latch the command
        SQ_IDLE: begin
          if (wq_pop) begin
            sq_tag <= wq_cmd[WCMD_TAG_LSB+:WCMD_TAG_W];
            sq_slot <= wq_cmd[WCMD_SLOT_LSB+:WCMD_SLOT_W];
            sq_ticket <= wq_cmd[WCMD_TICKET_LSB+:WCMD_TICKET_W];
            sq_ng <= wq_cmd[WCMD_NG_LSB+:WCMD_NG_W];
            sq_rw <= wq_cmd[WCMD_RW_LSB+:WCMD_RW_W];
            sq_pix8 <= {
              {(AXI_ADDR_W - WCMD_PIX_W - 3) {1'b0}}, wq_cmd[WCMD_PIX_LSB+:WCMD_PIX_W], 3'b000
            };
            sq_pitch8 <= {
              {(AXI_ADDR_W - WCMD_PITCH_W - 3) {1'b0}}, wq_cmd[WCMD_PITCH_LSB+:WCMD_PITCH_W], 3'b000
            };
            sq_soc_word <= wq_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W];
            sq_soc_pix <= wq_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W];
            sq_soc_row <= wq_cmd[WCMD_ADDR_LSB+:WCMD_ADDR_W];
            sq_row_base   <= {1'b0, wq_cmd[WCMD_SLOT_LSB+:WCMD_SLOT_W], 7'd0} +
                             {2'b00, wq_cmd[WCMD_SLOT_LSB+:WCMD_SLOT_W], 6'd0};
            sq_w <= {WCMD_WPP_W{1'b0}};
            sq_x <= {WCMD_PIXELS_W{1'b0}};
            sq_r <= {WCMD_ROWS_W{1'b0}};
            sq_woff <= {SPAD_ACT_AW{1'b0}};
            sq_beat <= 4'd0;
            sq_wpp_m1 <= wq_cmd[WCMD_WPP_LSB+:WCMD_WPP_W] - {{(WCMD_WPP_W - 1) {1'b0}}, 1'b1};
            sq_pix_m1 <= wq_cmd[WCMD_PIXELS_LSB+:WCMD_PIXELS_W] -
                         {{(WCMD_PIXELS_W - 1) {1'b0}}, 1'b1};
            sq_rows_m1 <= wq_cmd[WCMD_ROWS_LSB+:WCMD_ROWS_W] - {{(WCMD_ROWS_W - 1) {1'b0}}, 1'b1};
            sq_contig <= ({3'd0, wq_cmd[WCMD_PIX_LSB+:WCMD_PIX_W]} ==
                          wq_cmd[WCMD_WPP_LSB+:WCMD_WPP_W]);
            sq_empty <= (wq_cmd[WCMD_ROWS_LSB+:WCMD_ROWS_W] == {WCMD_ROWS_W{1'b0}}) ||
                        (wq_cmd[WCMD_PIXELS_LSB+:WCMD_PIXELS_W] == {WCMD_PIXELS_W{1'b0}}) ||
                        (wq_cmd[WCMD_WPP_LSB+:WCMD_WPP_W] == {WCMD_WPP_W{1'b0}});
            sq_state <= SQ_WAIT;
          end
        end

        // Wait for the slot token, and for an empty tile also for the fill
        SQ_WAIT: begin
          if (sq_stop) sq_state <= SQ_IDLE;
          else if (!cmd_flush && sq_tok_ok) sq_state <= sq_empty ? SQ_QUIET : SQ_RUN;
        end

        // Step through the words in SoC order
        SQ_RUN: begin
          if (gen) begin
            sq_beat <= burst_end ? 4'd0 : sq_beat + 4'd1;
            if (sq_beat == 4'd0) sq_burst_addr <= sq_soc_word;
            if (!w_last) begin
              sq_w        <= sq_w + {{(WCMD_WPP_W - 1) {1'b0}}, 1'b1};
              sq_woff     <= sq_woff + {2'b00, sq_ng};
              sq_soc_word <= sq_soc_word + 32'd8;
            end else begin
              sq_w    <= {WCMD_WPP_W{1'b0}};
              sq_woff <= {SPAD_ACT_AW{1'b0}};
              if (!x_last) begin
                sq_x        <= sq_x + {{(WCMD_PIXELS_W - 1) {1'b0}}, 1'b1};
                sq_soc_pix  <= sq_soc_pix + sq_pix8;
                sq_soc_word <= sq_soc_pix + sq_pix8;
              end else begin
                sq_x        <= {WCMD_PIXELS_W{1'b0}};
                sq_r        <= sq_r + {{(WCMD_ROWS_W - 1) {1'b0}}, 1'b1};
                sq_row_base <= sq_row_base + {2'b00, sq_rw};
                sq_soc_row  <= sq_soc_row + sq_pitch8;
                sq_soc_pix  <= sq_soc_row + sq_pitch8;
                sq_soc_word <= sq_soc_row + sq_pitch8;
              end
            end
            if (cmd_last) sq_state <= SQ_DRAIN;
          end else if (sq_stop && (sq_beat == 4'd0)) begin
            sq_state <= SQ_DRAIN;
          end
        end

        // Release the slot once it is full and its last word is back
        SQ_DRAIN: begin
          if (sq_reads_done && sq_stop) begin
            sq_state <= SQ_IDLE;
          end else if (sq_reads_done && sq_full) begin
            dma_act_release[sq_slot] <= 1'b1;
            sq_state                 <= SQ_IDLE;
          end
        end

        // Finish an empty tile behind every earlier response
        SQ_QUIET: begin
          if (sq_stop) begin
            sq_state <= SQ_IDLE;
          end else if (wr_quiet) begin
            dma_act_release[sq_slot] <= 1'b1;
            seq_empty_done           <= 1'b1;
            seq_empty_tag            <= sq_tag;
            sq_state                 <= SQ_IDLE;
          end
        end

        default: sq_state <= SQ_IDLE;
      endcase
    end
  end

  // Load the read request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid   <= 1'b0;
      req_bank    <= 3'd0;
      req_addr    <= {SPAD_ACT_AW{1'b0}};
      sq_inflight <= {INFL_W{1'b0}};
    end else if (cmd_clear) begin
      req_valid   <= 1'b0;
      sq_inflight <= {INFL_W{1'b0}};
    end else begin
      if (req_free) req_valid <= gen;
      if (gen) begin
        req_bank <= sq_x[2:0] + sq_w[2:0];
        req_addr <= sq_row_base + sq_woff + {3'd0, sq_x[9:3]};
      end
      sq_inflight <= sq_inflight + (req_fire ? INFL_ONE : {INFL_W{1'b0}}) -
                     (spad_dma_rd_data_valid ? INFL_ONE : {INFL_W{1'b0}});
    end
  end

endmodule
