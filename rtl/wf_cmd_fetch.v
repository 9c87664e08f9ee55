// Descriptor fetch

module wf_cmd_fetch (
    clk,
    rst_n,
    clr,
    enable,
    halt,
    now,
    job_valid,
    job_ready,
    job_addr,
    job_count,
    job_num,
    rd_valid,
    rd_cmd,
    rd_ready,
    desc_valid,
    desc_data,
    rd_err,
    rd_err_tag,
    retire_tag,
    out_valid,
    out_ready,
    out_ctx,
    out_first,
    out_last,
    out_start,
    err_valid,
    err_tag,
    err_code,
    tag_write,
    tag_write_tag,
    tag_write_job,
    tag_write_layer,
    check_tag,
    check_pending,
    busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DESC_W = DESC_CFG_BEATS * AXI_DATA_W;
  localparam integer DESC_SHIFT = 6;
  localparam [NPU_TAG_W-1:0] TAG_WINDOW = {1'b1, {(NPU_TAG_W - 1) {1'b0}}};
  localparam [NPU_TAG_W-1:0] PEEK_WINDOW = {1'b0, {(NPU_TAG_W - 1) {1'b1}}};

  localparam [3:0] F_IDLE = 4'd0;
  localparam [3:0] F_REQ = 4'd1;
  localparam [3:0] F_WAIT = 4'd2;
  localparam [3:0] F_PEEK = 4'd3;
  localparam [3:0] F_PEEK_WAIT = 4'd4;
  localparam [3:0] F_CHECK = 4'd5;
  localparam [3:0] F_CHECK_WAIT = 4'd6;
  localparam [3:0] F_NEXT = 4'd7;
  localparam [3:0] F_HALT = 4'd8;

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire enable;
  input wire halt;
  input wire [31:0] now;
  input wire job_valid;
  output wire job_ready;
  input wire [31:0] job_addr;
  input wire [7:0] job_count;
  input wire [7:0] job_num;
  output wire rd_valid;
  output wire [RCMD_W-1:0] rd_cmd;
  input wire rd_ready;
  input wire desc_valid;
  input wire [DESC_W-1:0] desc_data;
  input wire rd_err;
  input wire [NPU_TAG_W-1:0] rd_err_tag;
  input wire [NPU_TAG_W-1:0] retire_tag;
  output reg out_valid;
  input wire out_ready;
  output reg [LCTX_W-1:0] out_ctx;
  output reg out_first;
  output reg out_last;
  output reg [31:0] out_start;
  output reg err_valid;
  output reg [NPU_TAG_W-1:0] err_tag;
  output reg [7:0] err_code;
  output wire tag_write;
  output wire [NPU_TAG_W-1:0] tag_write_tag;
  output wire [7:0] tag_write_job;
  output wire [7:0] tag_write_layer;
  output wire [NPU_TAG_W-1:0] check_tag;
  output wire check_pending;
  output wire busy;

  reg [3:0] fetch_state;
  reg fetch_have_job;
  reg [31:0] fetch_job_addr;
  reg [7:0] fetch_count;
  reg [7:0] fetch_job;
  reg [7:0] fetch_layer;
  reg [NPU_TAG_W-1:0] fetch_tag;
  reg [31:0] fetch_pop_time;
  reg [DESC_W-1:0] fetch_desc;
  reg [DESC_W-1:0] fetch_peek;
  reg fetch_peek_valid;
  reg fetch_peek_failed;
  reg fetch_next_s2;
  reg prev_cas_out;
  reg prev_out16;
  reg [LCTX_ST_W_W-1:0] prev_st_w;
  reg [LCTX_ST_H_W-1:0] prev_st_h;
  reg [LCTX_OUT_C_W-1:0] prev_out_c;
  reg [LTILE_SLOT_W-1:0] prev_out_a;
  reg fetch_room;
  reg peek_room;

  wire check_done;
  wire [7:0] check_code;
  wire [LCTX_W-1:0] check_ctx;

  wire fetch_first = (fetch_layer == 8'd0);
  wire fetch_last = (fetch_layer == fetch_count - 8'd1);
  wire [31:0] fetch_desc_addr = fetch_job_addr + {18'd0, fetch_layer, {DESC_SHIFT{1'b0}}};
  wire [NPU_TAG_W-1:0] peek_tag = fetch_tag + 1'b1;
  wire desc_cas_out = desc_data[LCFG_CAS_OUT_BIT];
  wire peek_cas_out = fetch_peek[LCFG_CAS_OUT_BIT];
  wire out_free = !out_valid || out_ready;
  wire is_peek = (fetch_state == F_PEEK);

  assign job_ready = (fetch_state == F_IDLE) && !halt && enable && job_valid;

  // Keep every tag in flight within half the tag range of the oldest one
  // Tags are ordered by the sign of their difference, which holds only while
  // the layers from the oldest unretired one to the newest span at most 8 tags.
  // The flags lag the tags by a cycle: fetch_tag is stable for a cycle before
  // each read, and a late retire only delays the read.
  wire [NPU_TAG_W-1:0] tags_ahead = fetch_tag - retire_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_room <= 1'b0;
      peek_room  <= 1'b0;
    end else begin
      fetch_room <= (tags_ahead < TAG_WINDOW);
      peek_room  <= (tags_ahead < PEEK_WINDOW);
    end
  end

  // Descriptor read request
  assign rd_valid = ((fetch_state == F_REQ) && fetch_room) || (is_peek && peek_room);
  assign rd_cmd[RCMD_KIND_LSB+:RCMD_KIND_W] = RCMD_DESC;
  assign rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W] = is_peek ? peek_tag : fetch_tag;
  assign rd_cmd[RCMD_ADDR_LSB+:RCMD_ADDR_W] = fetch_desc_addr + (is_peek ? DESC_BYTES : 32'd0);
  assign rd_cmd[RCMD_SLOT_LSB+:RCMD_SLOT_W] = {RCMD_SLOT_W{1'b0}};
  assign rd_cmd[RCMD_TICKET_LSB+:RCMD_TICKET_W] = {RCMD_TICKET_W{1'b0}};
  assign rd_cmd[RCMD_WORDS_LSB+:RCMD_WORDS_W] = DESC_CFG_BEATS[RCMD_WORDS_W-1:0];
  assign rd_cmd[RCMD_W-1:RCMD_ROWS_LSB] = {(RCMD_W - RCMD_ROWS_LSB) {1'b0}};

  assign tag_write = rd_valid && rd_ready;
  assign tag_write_tag = is_peek ? peek_tag : fetch_tag;
  assign tag_write_job = fetch_job;
  assign tag_write_layer = fetch_layer + {7'd0, is_peek};

  // Sequence the fetch and check of one layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state       <= F_IDLE;
      fetch_have_job    <= 1'b0;
      fetch_job_addr    <= 32'd0;
      fetch_count       <= 8'd0;
      fetch_job         <= 8'd0;
      fetch_layer       <= 8'd0;
      fetch_tag         <= {NPU_TAG_W{1'b0}};
      fetch_pop_time    <= 32'd0;
      fetch_peek_valid  <= 1'b0;
      fetch_peek_failed <= 1'b0;
      fetch_next_s2     <= 1'b0;
      err_valid         <= 1'b0;
      err_tag           <= {NPU_TAG_W{1'b0}};
      err_code          <= CODE_OK;
    end else if (clr) begin
      fetch_state       <= F_IDLE;
      fetch_have_job    <= 1'b0;
      fetch_tag         <= {NPU_TAG_W{1'b0}};
      fetch_peek_valid  <= 1'b0;
      fetch_peek_failed <= 1'b0;
      err_valid         <= 1'b0;
    end else begin
      err_valid <= 1'b0;
      case (fetch_state)
        F_IDLE: begin
          if (job_ready) begin
            fetch_have_job <= 1'b1;
            fetch_job_addr <= job_addr;
            fetch_count    <= job_count;
            fetch_job      <= job_num;
            fetch_layer    <= 8'd0;
            fetch_pop_time <= now;
            fetch_state    <= F_REQ;
          end
        end

        F_REQ: begin
          if (tag_write) fetch_state <= F_WAIT;
        end

        F_WAIT: begin
          if (rd_err && (rd_err_tag == fetch_tag)) fetch_state <= F_HALT;
          else if (desc_valid) begin
            fetch_next_s2 <= 1'b0;
            if (desc_cas_out && !fetch_last && !halt) fetch_state <= F_PEEK;
            else fetch_state <= F_CHECK;
          end
        end

        F_PEEK: begin
          if (tag_write) fetch_state <= F_PEEK_WAIT;
        end

        // A failed look-ahead read leaves the producer with a plain layout
        F_PEEK_WAIT: begin
          if (rd_err && (rd_err_tag == peek_tag)) begin
            fetch_peek_failed <= 1'b1;
            fetch_state       <= F_CHECK;
          end else if (desc_valid) begin
            fetch_peek_valid <= 1'b1;
            fetch_next_s2    <= desc_data[LCFG_STRIDE2_BIT];
            fetch_state      <= F_CHECK;
          end
        end

        F_CHECK: fetch_state <= F_CHECK_WAIT;

        F_CHECK_WAIT: begin
          if (check_done) begin
            if (check_code != CODE_OK) begin
              err_valid   <= 1'b1;
              err_tag     <= fetch_tag;
              err_code    <= check_code;
              fetch_state <= F_HALT;
            end else begin
              fetch_layer <= fetch_layer + 8'd1;
              fetch_tag   <= fetch_tag + 1'b1;
              if (fetch_last) fetch_have_job <= 1'b0;
              fetch_state <= F_NEXT;
            end
          end
        end

        F_NEXT: begin
          if (out_free) begin
            if (fetch_peek_failed || halt) fetch_state <= F_HALT;
            else if (!fetch_have_job) fetch_state <= F_IDLE;
            else if (fetch_peek_valid) begin
              fetch_peek_valid <= 1'b0;
              fetch_next_s2    <= 1'b0;
              if (peek_cas_out && !fetch_last) fetch_state <= F_PEEK;
              else fetch_state <= F_CHECK;
            end else fetch_state <= F_REQ;
          end
        end

        default: fetch_state <= F_HALT;
      endcase
    end
  end

  // Hold the descriptor under check
  always @(posedge clk) begin
    if ((fetch_state == F_WAIT) && desc_valid) fetch_desc <= desc_data;
    else if ((fetch_state == F_NEXT) && out_free && fetch_peek_valid) fetch_desc <= fetch_peek;
    if ((fetch_state == F_PEEK_WAIT) && desc_valid) fetch_peek <= desc_data;
  end

  // Remember the previous layer of the job for the cascade rules
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_cas_out <= 1'b0;
      prev_out16   <= 1'b0;
      prev_st_w    <= {LCTX_ST_W_W{1'b0}};
      prev_st_h    <= {LCTX_ST_H_W{1'b0}};
      prev_out_c   <= {LCTX_OUT_C_W{1'b0}};
      prev_out_a   <= {LTILE_SLOT_W{1'b0}};
    end else if ((fetch_state == F_CHECK_WAIT) && check_done) begin
      prev_cas_out <= check_ctx[LCTX_CAS_OUT_LSB];
      prev_out16   <= check_ctx[LCTX_OUT16_LSB];
      prev_st_w    <= check_ctx[LCTX_ST_W_LSB+:LCTX_ST_W_W];
      prev_st_h    <= check_ctx[LCTX_ST_H_LSB+:LCTX_ST_H_W];
      prev_out_c   <= check_ctx[LCTX_OUT_C_LSB+:LCTX_OUT_C_W];
      prev_out_a   <= check_ctx[LCTX_OUT_A_LSB+:LCTX_OUT_A_W];
    end
  end

  // Hand a checked layer to the sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (clr) out_valid <= 1'b0;
    else if ((fetch_state == F_CHECK_WAIT) && check_done && (check_code == CODE_OK))
      out_valid <= 1'b1;
    else if (out_ready) out_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if ((fetch_state == F_CHECK_WAIT) && check_done) begin
      out_ctx   <= check_ctx;
      out_first <= fetch_first;
      out_last  <= fetch_last;
      out_start <= fetch_pop_time;
    end
  end

  // A layer between its fetch and its hand-over still counts as in flight
  assign check_tag = fetch_tag;
  assign check_pending = (fetch_state == F_PEEK) || (fetch_state == F_PEEK_WAIT) ||
      (fetch_state == F_CHECK) || (fetch_state == F_CHECK_WAIT);

  assign busy = fetch_have_job || out_valid || (fetch_state != F_IDLE);

  wf_cmd_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (fetch_state == F_CHECK),
      .desc        (fetch_desc),
      .desc_addr   (fetch_desc_addr),
      .tag         (fetch_tag),
      .first       (fetch_first),
      .last        (fetch_last),
      .next_s2     (fetch_next_s2),
      .prev_cas_out(prev_cas_out),
      .prev_out16  (prev_out16),
      .prev_st_w   (prev_st_w),
      .prev_st_h   (prev_st_h),
      .prev_out_c  (prev_out_c),
      .prev_out_a  (prev_out_a),
      .done        (check_done),
      .code        (check_code),
      .ctx         (check_ctx)
  );

endmodule
