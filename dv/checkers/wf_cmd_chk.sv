// Command processor checker

module wf_cmd_chk #(
    parameter int RCMD_BITS = 1,
    parameter int WCMD_BITS = 1,
    parameter int CCMD_BITS = 1,
    parameter int TAG_BITS  = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cmd_clear,
    input logic                 dma_idle,
    input logic                 post_idle,
    input logic [          2:0] cmd_qlevel,
    input logic                 queue_valid,
    input logic                 queue_ready,
    input logic                 regs_push_valid,
    input logic                 cmd_push_err,
    input logic                 cmd_rd_valid,
    input logic [RCMD_BITS-1:0] cmd_rd_cmd,
    input logic                 dma_rd_ready,
    input logic                 cmd_wr_valid,
    input logic [WCMD_BITS-1:0] cmd_wr_cmd,
    input logic                 dma_wr_ready,
    input logic                 cmd_cmp_valid,
    input logic [CCMD_BITS-1:0] cmd_cmp_cmd,
    input logic                 opf_cmp_ready,
    input logic [          3:0] tok_act_full,
    input logic [          1:0] tok_wgt_full,
    input logic [          3:0] dma_act_fill,
    input logic [          3:0] post_act_fill,
    input logic [          3:0] opf_act_release,
    input logic [          3:0] dma_act_release,
    input logic [          1:0] dma_wgt_fill,
    input logic [          1:0] opf_wgt_release,
    input logic [         31:0] tok_act_rows,
    input logic [          3:0] dma_act_row,
    input logic                 cmd_st_valid,
    input logic [WCMD_BITS-1:0] cmd_st_cmd,
    input logic                 dma_st_ready,
    input logic                 dma_wr_done,
    input logic                 dma_wr_done_err,
    input logic                 dma_wr_done_status,
    input logic                 cmd_ev_job_done,
    input logic                 cmd_ev_error,
    input logic                 cmd_ev_abort_done,
    input logic [ TAG_BITS-1:0] rd_tag,
    input logic [ TAG_BITS-1:0] wr_tag,
    input logic [ TAG_BITS-1:0] st_tag,
    input logic [ TAG_BITS-1:0] retire_tag,
    input logic                 err_valid,
    input logic [ TAG_BITS-1:0] err_tag
);

  localparam logic [2:0] QUEUE_DEPTH = 3'd4;

  // Job queue bounds
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_qlevel <= QUEUE_DEPTH)
  else $error("job queue level %0d over depth", cmd_qlevel);

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ready |-> queue_valid)
  else $error("job queue popped while empty");

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      (cmd_qlevel == QUEUE_DEPTH) && !queue_ready && regs_push_valid |=> cmd_push_err)
  else $error("push to a full queue not refused");

  // Slot token rules
  a_act_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      ((dma_act_fill | post_act_fill) & tok_act_full) == 4'd0)
  else $error("activation slot filled while full");

  a_act_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) (dma_act_fill & post_act_fill) == 4'd0)
  else $error("two producers filled one slot");

  a_act_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      ((opf_act_release | dma_act_release) & ~tok_act_full) == 4'd0)
  else $error("activation slot released while empty");

  a_act_release_one :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) (opf_act_release & dma_act_release) == 4'd0)
  else $error("two consumers released one slot");

  a_wgt_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) (dma_wgt_fill & tok_wgt_full) == 2'd0)
  else $error("weight slot filled while full");

  a_wgt_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) (opf_wgt_release & ~tok_wgt_full) == 2'd0)
  else $error("weight slot released while empty");

  // Landed rows only go to a slot that is being filled, and never pass the slot size
  a_row_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear) (dma_act_row & tok_act_full) == 4'd0)
  else $error("row landed in a full slot");

  a_row_release :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      (dma_act_row & (opf_act_release | dma_act_release)) == 4'd0)
  else $error("row landed in the cycle of a release");

  genvar gs;
  generate
    for (gs = 0; gs < 4; gs++) begin : gen_rows
      a_rows_bound :
      assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
          tok_act_rows[gs*8+:8] <= 8'd192)
      else $error("slot %0d counts more rows than it holds", gs);

      a_rows_cleared :
      assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
          opf_act_release[gs] || dma_act_release[gs] |=> tok_act_rows[gs*8+:8] == 8'd0)
      else $error("slot %0d rows not cleared by its release", gs);
    end
  endgenerate

  // Status records: stable until taken, and a job completes only at an OKAY record response
  a_st_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_st_valid && !dma_st_ready |=> cmd_st_valid && $stable(
      cmd_st_cmd
  ))
  else $error("status record dropped or changed before ready");

  a_job_done_status :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ev_job_done |-> $past(
      dma_wr_done && dma_wr_done_status && !dma_wr_done_err
  ))
  else $error("job done without an OKAY status record response");

  // Command channels hold valid and payload until taken
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_rd_valid && !dma_rd_ready |=> cmd_rd_valid && $stable(
      cmd_rd_cmd
  ))
  else $error("read command dropped or changed before ready");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_wr_valid && !dma_wr_ready |=> cmd_wr_valid && $stable(
      cmd_wr_cmd
  ))
  else $error("write command dropped or changed before ready");

  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_cmp_valid && !opf_cmp_ready |=> cmd_cmp_valid && $stable(
      cmd_cmp_cmd
  ))
  else $error("compute command dropped or changed before ready");

  // Clear only once the engines are idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_clear |-> dma_idle && post_idle)
  else $error("cmd_clear while an engine is busy");

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_clear |=> !cmd_clear)
  else $error("cmd_clear longer than one cycle");

  // Tag window: tags are ordered by the sign of their difference, so every tag
  // in use must lie at most 7 ahead of the oldest layer without its OKAY record
  function automatic logic in_window(input logic [TAG_BITS-1:0] tag,
                                     input logic [TAG_BITS-1:0] oldest);
    logic [TAG_BITS-1:0] ahead;
    ahead = tag - oldest;
    return !ahead[TAG_BITS-1];
  endfunction

  a_rd_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_rd_valid && dma_rd_ready |-> in_window(rd_tag, retire_tag))
  else $error("read command of tag %0d outside the window from tag %0d", rd_tag, retire_tag);

  a_wr_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_wr_valid && dma_wr_ready |-> in_window(wr_tag, retire_tag))
  else $error("store command of tag %0d outside the window from tag %0d", wr_tag, retire_tag);

  a_st_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      cmd_st_valid && dma_st_ready |-> in_window(st_tag, retire_tag))
  else $error("status record of tag %0d outside the window from tag %0d", st_tag, retire_tag);

  a_err_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      err_valid |-> in_window(err_tag, retire_tag))
  else $error("recorded error tag %0d outside the window from tag %0d", err_tag, retire_tag);

  a_event_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_ev_error && cmd_ev_abort_done))
  else $error("error and abort done in one cycle");

endmodule

bind wf_cmd wf_cmd_chk #(
    .RCMD_BITS(RCMD_W),
    .WCMD_BITS(WCMD_W),
    .CCMD_BITS(CCMD_W),
    .TAG_BITS (NPU_TAG_W)
) u_cmd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_clear         (cmd_clear),
    .dma_idle          (dma_idle),
    .post_idle         (post_idle),
    .cmd_qlevel        (cmd_qlevel),
    .queue_valid       (queue_valid),
    .queue_ready       (queue_ready),
    .regs_push_valid   (regs_push_valid),
    .cmd_push_err      (cmd_push_err),
    .cmd_rd_valid      (cmd_rd_valid),
    .cmd_rd_cmd        (cmd_rd_cmd),
    .dma_rd_ready      (dma_rd_ready),
    .cmd_wr_valid      (cmd_wr_valid),
    .cmd_wr_cmd        (cmd_wr_cmd),
    .dma_wr_ready      (dma_wr_ready),
    .cmd_cmp_valid     (cmd_cmp_valid),
    .cmd_cmp_cmd       (cmd_cmp_cmd),
    .opf_cmp_ready     (opf_cmp_ready),
    .tok_act_full      (tok_act_full),
    .tok_wgt_full      (tok_wgt_full),
    .dma_act_fill      (dma_act_fill),
    .post_act_fill     (post_act_fill),
    .opf_act_release   (opf_act_release),
    .dma_act_release   (dma_act_release),
    .dma_wgt_fill      (dma_wgt_fill),
    .opf_wgt_release   (opf_wgt_release),
    .tok_act_rows      (tok_act_rows),
    .dma_act_row       (dma_act_row),
    .cmd_st_valid      (cmd_st_valid),
    .cmd_st_cmd        (cmd_st_cmd),
    .dma_st_ready      (dma_st_ready),
    .dma_wr_done       (dma_wr_done),
    .dma_wr_done_err   (dma_wr_done_err),
    .dma_wr_done_status(dma_wr_done_status),
    .cmd_ev_job_done   (cmd_ev_job_done),
    .cmd_ev_error      (cmd_ev_error),
    .cmd_ev_abort_done (cmd_ev_abort_done),
    .rd_tag            (cmd_rd_cmd[RCMD_TAG_LSB+:RCMD_TAG_W]),
    .wr_tag            (cmd_wr_cmd[WCMD_TAG_LSB+:WCMD_TAG_W]),
    .st_tag            (cmd_st_cmd[WCMD_TAG_LSB+:WCMD_TAG_W]),
    .retire_tag        (retire_tag),
    .err_valid         (err_valid),
    .err_tag           (err_tag)
);
