// DMA read bookkeeping checker

module wf_dma_rd_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_flush,
    input logic       cmd_clear,
    input logic       arvalid,
    input logic       arready,
    input logic       rvalid,
    input logic       rready,
    input logic       rlast,
    input logic       rbuf_wr_ready,
    input logic       rq_valid,
    input logic [2:0] ag_state,
    input logic [1:0] ag_kind,
    input logic [7:0] ag_fence,
    input logic [7:0] dma_stores_done,
    input logic [3:0] ag_outst,
    input logic       dma_rd_idle,
    input logic       dma_act_wr_valid,
    input logic       spad_dma_act_wr_ready,
    input logic       dma_wgt_wr_valid,
    input logic       spad_dma_wgt_wr_ready,
    input logic       dma_desc_valid
);

  localparam logic [1:0] KIND_DESC = 2'd0;
  localparam logic [1:0] KIND_WGT = 2'd1;
  localparam int OUTSTANDING = 8;

  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;
  wire ag_load = (ag_kind != KIND_DESC) && (ag_kind != KIND_WGT);
  wire [7:0] fence_gap = dma_stores_done - ag_fence;

  // Count bursts and beats since the last clear
  int chk_bursts;
  int chk_received;
  int chk_delivered;
  logic chk_flushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || cmd_clear) begin
      chk_bursts    <= 0;
      chk_received  <= 0;
      chk_delivered <= 0;
      chk_flushed   <= 1'b0;
    end else begin
      chk_bursts <= chk_bursts + int'(ar_fire) - int'(r_fire && rlast);
      chk_received <= chk_received + int'(r_fire);
      chk_delivered <= chk_delivered + int'(dma_act_wr_valid && spad_dma_act_wr_ready) +
                       int'(dma_wgt_wr_valid && spad_dma_wgt_wr_ready) + 4 * int'(dma_desc_valid);
      if (cmd_flush) chk_flushed <= 1'b1;
    end
  end

  wire chk_quiet = dma_rd_idle && !rq_valid && (ag_state == 3'd0) && !chk_flushed;

  // Read bursts outstanding never pass 8
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   chk_bursts <= OUTSTANDING && ag_outst <= OUTSTANDING)
  else $error("more than %0d read bursts outstanding", OUTSTANDING);

  // Every beat is taken into the read buffer
  a_rd_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rbuf_wr_ready)
  else $error("read beat arrived with the read buffer full");

  // A load address waits for the stores of its fence
  a_rd_fence :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   ar_fire && ag_load |-> !fence_gap[7])
  else $error("load address issued before store %0d completed", ag_fence);

  // No beat is delivered twice, and none is lost once the engine is quiet
  a_rd_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear || chk_flushed)
                   chk_delivered <= chk_received)
  else $error("%0d read words delivered for %0d beats", chk_delivered, chk_received);

  a_rd_all_delivered :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
                   chk_quiet |-> chk_delivered + 4 * int'(dma_desc_valid) +
                       int'(dma_act_wr_valid && spad_dma_act_wr_ready) +
                       int'(dma_wgt_wr_valid && spad_dma_wgt_wr_ready) == chk_received)
  else $error("read engine quiet with %0d of %0d beats delivered", chk_delivered, chk_received);

endmodule

bind wf_dma_rd wf_dma_rd_chk u_wf_dma_rd_chk (.*);
