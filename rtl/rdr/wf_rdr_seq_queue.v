// Radar frame queue and descriptor look-ahead

module wf_rdr_seq_queue (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_clear,
    input  wire         reg_enable,
    input  wire         reg_push,
    input  wire [ 31:0] reg_push_addr,
    input  wire         push_block,
    input  wire         queue_pop,
    input  wire         queue_discard,
    input  wire         fetch_hold,
    output wire         queue_push_refused,
    output wire [  1:0] queue_level,
    output wire [ 31:0] queue_next_frame,
    output wire         head_valid,
    output wire [ 31:0] head_frame,
    output wire         head_checked,
    output wire         head_failed,
    output wire [  7:0] head_code,
    output wire [  7:0] head_field,
    output wire [639:0] head_desc,
    output wire         fetch_active,
    output wire         fetch_rd_valid,
    input  wire         fetch_rd_ready,
    output wire [ 31:0] fetch_rd_addr,
    input  wire         dma_rd_data_valid,
    input  wire [ 63:0] dma_rd_data,
    input  wire [  1:0] dma_rd_data_dest,
    input  wire         dma_rd_err,
    input  wire [  1:0] dma_rd_err_dest
);

  // Shared tables define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] FETCH_IDLE = 2'd0;
  localparam [1:0] FETCH_CMD = 2'd1;
  localparam [1:0] FETCH_DATA = 2'd2;
  localparam [1:0] FETCH_CHECK = 2'd3;
  localparam [3:0] LAST_BEAT = RDR_DESC_BEATS[3:0] - 4'd1;

  reg [1:0] entry_valid;
  reg [31:0] entry_addr[0:1];
  reg [31:0] entry_frame[0:1];
  reg [31:0] next_frame;
  reg checked;
  reg failed;
  reg [7:0] fail_code;
  reg [7:0] fail_field;
  reg [1:0] fetch_state;
  reg [3:0] fetch_beat;
  reg fetch_err;
  reg fetch_shown;
  reg [639:0] desc_buf;
  wire [7:0] check_code;
  wire [7:0] check_field;

  // Judge a push against the queue after a pop in the same cycle
  wire [1:0] level_now = {1'b0, entry_valid[0]} + {1'b0, entry_valid[1]};
  wire [1:0] level_after_pop = level_now - {1'b0, queue_pop};
  wire push_accept = reg_push && !push_block && !queue_discard && (level_after_pop != 2'd2);

  assign queue_push_refused = reg_push && !push_accept;

  // Update queue entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid    <= 2'b00;
      entry_addr[0]  <= 32'd0;
      entry_addr[1]  <= 32'd0;
      entry_frame[0] <= 32'd0;
      entry_frame[1] <= 32'd0;
      next_frame     <= 32'd0;
    end else if (queue_discard) begin
      entry_valid <= 2'b00;
    end else begin
      if (queue_pop) begin
        entry_valid    <= {1'b0, entry_valid[1]};
        entry_addr[0]  <= entry_addr[1];
        entry_frame[0] <= entry_frame[1];
      end
      if (push_accept) begin
        next_frame <= next_frame + 32'd1;
        if (level_after_pop == 2'd0) begin
          entry_valid[0] <= 1'b1;
          entry_addr[0]  <= reg_push_addr;
          entry_frame[0] <= next_frame;
        end else begin
          entry_valid[1] <= 1'b1;
          entry_addr[1]  <= reg_push_addr;
          entry_frame[1] <= next_frame;
        end
      end
    end
  end

  // Fetch the head descriptor
  // Beats of a fetch are always taken to its end, even when the queue has
  // been discarded meanwhile, so that none is left for a later fetch.
  wire desc_beat = dma_rd_data_valid && (dma_rd_data_dest == RDR_DEST_DESC);
  wire fetch_start = (fetch_state == FETCH_IDLE) && entry_valid[0] && !checked && reg_enable &&
      !fetch_hold && !queue_pop && !queue_discard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      fetch_beat  <= 4'd0;
      fetch_err   <= 1'b0;
    end else if (seq_clear) begin
      fetch_state <= FETCH_IDLE;
      fetch_beat  <= 4'd0;
      fetch_err   <= 1'b0;
    end else begin
      case (fetch_state)
        FETCH_IDLE: begin
          fetch_beat <= 4'd0;
          fetch_err  <= 1'b0;
          if (fetch_start) fetch_state <= FETCH_CMD;
        end
        FETCH_CMD: begin
          if (!fetch_rd_valid) fetch_state <= FETCH_IDLE;
          else if (fetch_rd_ready) fetch_state <= FETCH_DATA;
        end
        FETCH_DATA: begin
          if (desc_beat) begin
            fetch_beat <= fetch_beat + 4'd1;
            if (fetch_beat == LAST_BEAT) fetch_state <= FETCH_CHECK;
          end
        end
        default: fetch_state <= FETCH_IDLE;
      endcase
      if (dma_rd_err && (dma_rd_err_dest == RDR_DEST_DESC)) fetch_err <= 1'b1;
    end
  end

  // Withdraw a fetch that ENABLE clears before it is presented
  // A command already presented stays until taken, as the handshake requires.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_shown <= 1'b0;
    else fetch_shown <= fetch_rd_valid && !fetch_rd_ready;
  end

  // Collect descriptor beats
  always @(posedge clk) begin
    if ((fetch_state == FETCH_DATA) && desc_beat) desc_buf[64*fetch_beat+:64] <= dma_rd_data;
  end

  wf_rdr_seq_check u_check (
      .desc       (desc_buf),
      .check_code (check_code),
      .check_field(check_field)
  );

  // Record the check of the head
  // A read error fails the frame with no field, ahead of any rule, because
  // the data it delivered means nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked    <= 1'b0;
      failed     <= 1'b0;
      fail_code  <= RDR_ERR_NONE;
      fail_field <= RDR_FIELD_NONE;
    end else if (queue_pop || queue_discard || seq_clear) begin
      checked <= 1'b0;
      failed  <= 1'b0;
    end else if ((fetch_state == FETCH_CHECK) && entry_valid[0]) begin
      checked <= 1'b1;
      if (fetch_err || (dma_rd_err && (dma_rd_err_dest == RDR_DEST_DESC))) begin
        failed     <= 1'b1;
        fail_code  <= RDR_ERR_RD;
        fail_field <= RDR_FIELD_NONE;
      end else begin
        failed     <= check_code != RDR_ERR_NONE;
        fail_code  <= check_code;
        fail_field <= check_field;
      end
    end
  end

  assign queue_level = level_now;
  assign queue_next_frame = next_frame;
  assign head_valid = entry_valid[0];
  assign head_frame = entry_frame[0];
  assign head_checked = checked;
  assign head_failed = failed;
  assign head_code = fail_code;
  assign head_field = fail_field;
  assign head_desc = desc_buf;
  assign fetch_active = fetch_state != FETCH_IDLE;
  assign fetch_rd_valid = (fetch_state == FETCH_CMD) && !fetch_hold && (reg_enable || fetch_shown);
  assign fetch_rd_addr = entry_addr[0];

endmodule
