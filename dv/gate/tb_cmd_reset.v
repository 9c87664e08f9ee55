// Gate-level reset test of the command processor

`timescale 1ns / 1ps

module tb_cmd_reset;

  `include "wf_params.vh"
  `include "wf_desc.vh"
  `include "wf_ctx.vh"

  localparam integer DESC_W = DESC_CFG_BEATS * AXI_DATA_W;
  localparam real RESET_TIME = 40.0;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg clk_run;
  reg rst_n;
  reg regs_enable;
  reg regs_abort;
  reg regs_push_valid;
  reg [31:0] regs_push_addr;
  reg [7:0] regs_push_count;
  reg regs_status_pending;
  wire cmd_push_err;
  wire cmd_ev_job_done;
  wire cmd_ev_error;
  wire cmd_ev_abort_done;
  wire [7:0] cmd_err_code;
  wire [7:0] cmd_err_layer;
  wire [7:0] cmd_err_job;
  wire cmd_busy;
  wire cmd_draining;
  wire [2:0] cmd_qlevel;
  wire cmd_rd_valid;
  wire [RCMD_W-1:0] cmd_rd_cmd;
  reg dma_rd_ready;
  wire cmd_wr_valid;
  wire [WCMD_W-1:0] cmd_wr_cmd;
  reg dma_wr_ready;
  wire cmd_st_valid;
  wire [WCMD_W-1:0] cmd_st_cmd;
  reg dma_st_ready;
  wire cmd_cmp_valid;
  wire [CCMD_W-1:0] cmd_cmp_cmd;
  reg opf_cmp_ready;
  reg dma_desc_valid;
  reg [DESC_W-1:0] dma_desc_data;
  reg dma_rd_err;
  reg [NPU_TAG_W-1:0] dma_rd_err_tag;
  reg dma_wr_done;
  reg dma_wr_done_err;
  reg [NPU_TAG_W-1:0] dma_wr_done_tag;
  reg dma_wr_done_status;
  reg dma_idle;
  reg post_idle;
  wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  wire [SPAD_WGT_SLOTS-1:0] tok_wgt_full;
  wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_act_rows;
  wire [SPAD_ACT_SLOTS*SPAD_ROWS_W-1:0] tok_out_rows;
  reg [SPAD_ACT_SLOTS-1:0] dma_act_fill;
  reg [SPAD_ACT_SLOTS-1:0] dma_act_row;
  reg [SPAD_ACT_SLOTS-1:0] dma_act_release;
  reg [SPAD_WGT_SLOTS-1:0] dma_wgt_fill;
  reg [SPAD_ACT_SLOTS-1:0] post_act_fill;
  reg [SPAD_ACT_SLOTS*POST_ROWS_W-1:0] post_act_rows;
  reg [SPAD_ACT_SLOTS-1:0] opf_act_release;
  reg [SPAD_WGT_SLOTS-1:0] opf_wgt_release;
  reg post_layer_done;
  reg [NPU_TAG_W-1:0] post_layer_done_tag;
  reg tenc_stat_step;
  reg tenc_stat_start;
  reg [NPU_PAIRS_W-1:0] tenc_stat_pairs;
  reg [NPU_TAG_W-1:0] tenc_stat_tag;
  reg tenc_stat_wait_drain;
  reg opf_stat_wait_dma;
  reg [NPU_TAG_W-1:0] opf_stat_tag;
  reg post_stat_wait_slot;
  wire cmd_flush_dma;
  wire cmd_flush_opf;
  wire cmd_flush_post;
  wire cmd_clear_dma;
  wire cmd_clear_opf;
  wire cmd_clear_tenc;
  wire [NPU_LANES-1:0] cmd_clear_lane;
  wire cmd_clear_pe;
  wire cmd_clear_post;
  wire [SPAD_ACT_SLOTS-1:0] cmd_act_slot_use;
  wire cmd_wgt_use;

  integer cycle;
  integer errors;
  integer unknown_bits;

  wf_cmd dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable),
      .regs_abort          (regs_abort),
      .regs_push_valid     (regs_push_valid),
      .regs_push_addr      (regs_push_addr),
      .regs_push_count     (regs_push_count),
      .regs_status_pending (regs_status_pending),
      .cmd_push_err        (cmd_push_err),
      .cmd_ev_job_done     (cmd_ev_job_done),
      .cmd_ev_error        (cmd_ev_error),
      .cmd_ev_abort_done   (cmd_ev_abort_done),
      .cmd_err_code        (cmd_err_code),
      .cmd_err_layer       (cmd_err_layer),
      .cmd_err_job         (cmd_err_job),
      .cmd_busy            (cmd_busy),
      .cmd_draining        (cmd_draining),
      .cmd_qlevel          (cmd_qlevel),
      .cmd_rd_valid        (cmd_rd_valid),
      .cmd_rd_cmd          (cmd_rd_cmd),
      .dma_rd_ready        (dma_rd_ready),
      .cmd_wr_valid        (cmd_wr_valid),
      .cmd_wr_cmd          (cmd_wr_cmd),
      .dma_wr_ready        (dma_wr_ready),
      .cmd_st_valid        (cmd_st_valid),
      .cmd_st_cmd          (cmd_st_cmd),
      .dma_st_ready        (dma_st_ready),
      .cmd_cmp_valid       (cmd_cmp_valid),
      .cmd_cmp_cmd         (cmd_cmp_cmd),
      .opf_cmp_ready       (opf_cmp_ready),
      .dma_desc_valid      (dma_desc_valid),
      .dma_desc_data       (dma_desc_data),
      .dma_rd_err          (dma_rd_err),
      .dma_rd_err_tag      (dma_rd_err_tag),
      .dma_wr_done         (dma_wr_done),
      .dma_wr_done_err     (dma_wr_done_err),
      .dma_wr_done_tag     (dma_wr_done_tag),
      .dma_wr_done_status  (dma_wr_done_status),
      .dma_idle            (dma_idle),
      .post_idle           (post_idle),
      .tok_act_use         (tok_act_use),
      .tok_act_full        (tok_act_full),
      .tok_wgt_full        (tok_wgt_full),
      .tok_act_rows        (tok_act_rows),
      .tok_out_rows        (tok_out_rows),
      .dma_act_fill        (dma_act_fill),
      .dma_act_row         (dma_act_row),
      .dma_act_release     (dma_act_release),
      .dma_wgt_fill        (dma_wgt_fill),
      .post_act_fill       (post_act_fill),
      .post_act_rows       (post_act_rows),
      .opf_act_release     (opf_act_release),
      .opf_wgt_release     (opf_wgt_release),
      .post_layer_done     (post_layer_done),
      .post_layer_done_tag (post_layer_done_tag),
      .tenc_stat_step      (tenc_stat_step),
      .tenc_stat_start     (tenc_stat_start),
      .tenc_stat_pairs     (tenc_stat_pairs),
      .tenc_stat_tag       (tenc_stat_tag),
      .tenc_stat_wait_drain(tenc_stat_wait_drain),
      .opf_stat_wait_dma   (opf_stat_wait_dma),
      .opf_stat_tag        (opf_stat_tag),
      .post_stat_wait_slot (post_stat_wait_slot),
      .cmd_flush_dma       (cmd_flush_dma),
      .cmd_flush_opf       (cmd_flush_opf),
      .cmd_flush_post      (cmd_flush_post),
      .cmd_clear_dma       (cmd_clear_dma),
      .cmd_clear_opf       (cmd_clear_opf),
      .cmd_clear_tenc      (cmd_clear_tenc),
      .cmd_clear_lane      (cmd_clear_lane),
      .cmd_clear_pe        (cmd_clear_pe),
      .cmd_clear_post      (cmd_clear_post),
      .cmd_act_slot_use    (cmd_act_slot_use),
      .cmd_wgt_use         (cmd_wgt_use)
  );

  // Run the 80 MHz clock once reset is released
  initial begin
    clk = 1'b0;
    clk_run = 1'b0;
  end
  always #6.25 clk = clk_run & ~clk;

  // Count the bits of a value that are neither 0 nor 1
  function integer unknowns;
    input [4095:0] value;
    input integer width;
    integer index;
    begin
      unknowns = 0;
      for (index = 0; index < width; index = index + 1) begin
        if (value[index] !== 1'b0 && value[index] !== 1'b1) unknowns = unknowns + 1;
      end
    end
  endfunction

  // Require a control output to be known
  task check_known;
    input [8*32-1:0] name;
    input [4095:0] value;
    input integer width;
    begin
      if (unknowns(value, width) != 0) begin
        $display("gate reset: cycle %0d %0s has %0d unknown bits", cycle, name, unknowns(value, width));
        errors = errors + 1;
      end
    end
  endtask

  // Require a control output to hold its idle value
  task check_idle;
    input [8*32-1:0] name;
    input [4095:0] value;
    input [4095:0] expected;
    input integer width;
    begin
      check_known(name, value, width);
      if (unknowns(value, width) == 0 && value !== expected) begin
        $display("gate reset: cycle %0d %0s is %0h, expected %0h", cycle, name, value, expected);
        errors = errors + 1;
      end
    end
  endtask

  // Check every control output
  task check_controls;
    begin
      check_idle("cmd_push_err", cmd_push_err, 1'b0, 1);
      check_idle("cmd_ev_job_done", cmd_ev_job_done, 1'b0, 1);
      check_idle("cmd_ev_error", cmd_ev_error, 1'b0, 1);
      check_idle("cmd_ev_abort_done", cmd_ev_abort_done, 1'b0, 1);
      check_idle("cmd_busy", cmd_busy, 1'b0, 1);
      check_idle("cmd_draining", cmd_draining, 1'b0, 1);
      check_idle("cmd_qlevel", cmd_qlevel, 3'd0, 3);
      check_idle("cmd_rd_valid", cmd_rd_valid, 1'b0, 1);
      check_idle("cmd_wr_valid", cmd_wr_valid, 1'b0, 1);
      check_idle("cmd_st_valid", cmd_st_valid, 1'b0, 1);
      check_idle("cmd_cmp_valid", cmd_cmp_valid, 1'b0, 1);
      check_known("tok_act_use", tok_act_use, (SPAD_ACT_SLOTS*SPAD_TICKET_W));
      check_known("tok_act_full", tok_act_full, SPAD_ACT_SLOTS);
      check_known("tok_wgt_full", tok_wgt_full, SPAD_WGT_SLOTS);
      check_known("tok_act_rows", tok_act_rows, (SPAD_ACT_SLOTS*SPAD_ROWS_W));
      check_known("tok_out_rows", tok_out_rows, (SPAD_ACT_SLOTS*SPAD_ROWS_W));
      check_known("cmd_flush_dma", cmd_flush_dma, 1);
      check_known("cmd_flush_opf", cmd_flush_opf, 1);
      check_known("cmd_flush_post", cmd_flush_post, 1);
      check_known("cmd_clear_dma", cmd_clear_dma, 1);
      check_known("cmd_clear_opf", cmd_clear_opf, 1);
      check_known("cmd_clear_tenc", cmd_clear_tenc, 1);
      check_known("cmd_clear_lane", cmd_clear_lane, NPU_LANES);
      check_known("cmd_clear_pe", cmd_clear_pe, 1);
      check_known("cmd_clear_post", cmd_clear_post, 1);
      check_known("cmd_act_slot_use", cmd_act_slot_use, SPAD_ACT_SLOTS);
      check_known("cmd_wgt_use", cmd_wgt_use, 1);
    end
  endtask

  initial begin
    errors = 0;
    cycle = -1;

    // Hold reset with the controls idle and every data input unknown
    rst_n = 1'b0;
    regs_enable = 1'b0;
    regs_abort = 1'b0;
    regs_push_valid = 1'b0;
    regs_push_addr = {32{1'bx}};
    regs_push_count = {8{1'bx}};
    regs_status_pending = 1'b0;
    dma_rd_ready = 1'b0;
    dma_wr_ready = 1'b0;
    dma_st_ready = 1'b0;
    opf_cmp_ready = 1'b0;
    dma_desc_valid = 1'b0;
    dma_desc_data = {DESC_W{1'bx}};
    dma_rd_err = 1'b0;
    dma_rd_err_tag = {NPU_TAG_W{1'bx}};
    dma_wr_done = 1'b0;
    dma_wr_done_err = 1'bx;
    dma_wr_done_tag = {NPU_TAG_W{1'bx}};
    dma_wr_done_status = 1'bx;
    dma_idle = 1'b1;
    post_idle = 1'b1;
    dma_act_fill = {SPAD_ACT_SLOTS{1'b0}};
    dma_act_row = {SPAD_ACT_SLOTS{1'b0}};
    dma_act_release = {SPAD_ACT_SLOTS{1'b0}};
    dma_wgt_fill = {SPAD_WGT_SLOTS{1'b0}};
    post_act_fill = {SPAD_ACT_SLOTS{1'b0}};
    post_act_rows = {(SPAD_ACT_SLOTS*POST_ROWS_W){1'b0}};
    opf_act_release = {SPAD_ACT_SLOTS{1'b0}};
    opf_wgt_release = {SPAD_WGT_SLOTS{1'b0}};
    post_layer_done = 1'b0;
    post_layer_done_tag = {NPU_TAG_W{1'bx}};
    tenc_stat_step = 1'b0;
    tenc_stat_start = 1'b0;
    tenc_stat_pairs = {NPU_PAIRS_W{1'bx}};
    tenc_stat_tag = {NPU_TAG_W{1'bx}};
    tenc_stat_wait_drain = 1'b0;
    opf_stat_wait_dma = 1'b0;
    opf_stat_tag = {NPU_TAG_W{1'bx}};
    post_stat_wait_slot = 1'b0;

    // Keep the clock stopped so that only the reset clears the state
    $display("gate reset: holding reset for %0.1f ns from unknown state", RESET_TIME);
    #(RESET_TIME);
    check_controls;

    // Release reset, then start the clock
    rst_n = 1'b1;
    #1.0;
    clk_run = 1'b1;
    $display("gate reset: reset released");

    // Check the controls on every idle cycle
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls;
    end
    $display("gate reset: %0d idle cycles checked", IDLE_CYCLES);

    // Report unknown data outputs, which carry no meaning while idle
    unknown_bits = unknowns(cmd_err_code, 8);
    $display("gate reset: cmd_err_code has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(cmd_err_layer, 8);
    $display("gate reset: cmd_err_layer has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(cmd_err_job, 8);
    $display("gate reset: cmd_err_job has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(cmd_rd_cmd, RCMD_W);
    $display("gate reset: cmd_rd_cmd has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(cmd_wr_cmd, WCMD_W);
    $display("gate reset: cmd_wr_cmd has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(cmd_st_cmd, WCMD_W);
    $display("gate reset: cmd_st_cmd has %0d unknown bits", unknown_bits);
    unknown_bits = unknowns(cmd_cmp_cmd, CCMD_W);
    $display("gate reset: cmd_cmp_cmd has %0d unknown bits", unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
