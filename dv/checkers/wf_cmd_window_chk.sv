// Layer tag window checkers

module wf_cmd_stat_chk #(
    parameter int TAG_BITS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                status_held,
    input logic                status_valid,
    input logic                status_ready,
    input logic [TAG_BITS-1:0] status_tag,
    input logic                done_status,
    input logic                dma_wr_done_err,
    input logic                err_valid,
    input logic [TAG_BITS-1:0] sent_tag,
    input logic [TAG_BITS-1:0] retire_tag
);

  localparam logic [TAG_BITS-1:0] WINDOW = TAG_BITS'(1) << (TAG_BITS - 1);

  // Count records handed to the DMA since the last clear
  logic [TAG_BITS-1:0] next_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_tag <= '0;
    else if (clr) next_tag <= '0;
    else if (status_valid && status_ready) next_tag <= next_tag + 1'b1;
  end

  // One record per layer, handed out and answered in layer order
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      status_valid && status_ready |-> status_tag == next_tag)
  else $error("status record of tag %0d handed out where tag %0d is next", status_tag, next_tag);

  // A held record waits for room in the response tracker and is never dropped
  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      status_held && !status_valid |=> status_held && $stable(status_tag))
  else $error("status record of tag %0d dropped before it was handed out", $past(status_tag));

  a_retire_tag :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      done_status && !dma_wr_done_err && !err_valid |-> sent_tag == retire_tag)
  else $error("record of tag %0d retires while tag %0d is the oldest", sent_tag, retire_tag);

  a_retire_behind :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      TAG_BITS'(next_tag - retire_tag) <= WINDOW)
  else $error("retired up to tag %0d with records handed out up to tag %0d", retire_tag, next_tag);

endmodule

module wf_cmd_fetch_chk #(
    parameter int TAG_BITS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic [TAG_BITS-1:0] fetch_tag,
    input logic [TAG_BITS-1:0] retire_tag
);

  localparam logic [TAG_BITS-1:0] WINDOW = TAG_BITS'(1) << (TAG_BITS - 1);

  // The next layer to fetch lies at most 8 tags ahead of the oldest unretired one
  a_fetch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      TAG_BITS'(fetch_tag - retire_tag) <= WINDOW)
  else $error("fetch at tag %0d with tag %0d the oldest unretired layer", fetch_tag, retire_tag);

endmodule

bind wf_cmd_stat wf_cmd_stat_chk #(
    .TAG_BITS(NPU_TAG_W)
) u_stat_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clr            (clr),
    .status_held    (status_held),
    .status_valid   (status_valid),
    .status_ready   (status_ready),
    .status_tag     (status_cmd[WCMD_TAG_LSB+:WCMD_TAG_W]),
    .done_status    (done_status),
    .dma_wr_done_err(dma_wr_done_err),
    .err_valid      (err_valid),
    .sent_tag       (sent_tag),
    .retire_tag     (retire_tag)
);

bind wf_cmd_fetch wf_cmd_fetch_chk #(
    .TAG_BITS(NPU_TAG_W)
) u_fetch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clr       (clr),
    .fetch_tag (fetch_tag),
    .retire_tag(retire_tag)
);
