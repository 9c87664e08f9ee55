// Radar detection FIFO checker

module wf_rdr_det_fifo_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic        det_push,
    input logic [47:0] det_entry,
    input logic        cfar_det_valid,
    input logic        ang_det_ready,
    input logic [47:0] det_head,
    input logic [ 8:0] det_level
);

  // The FIFO room and the MAXDET limit are checked by wf_rdr_cfar_chk. ang_det_ready comes
  // from another gated clock domain, so the scoreboard samples it in a procedural block like
  // the FIFO's own flops, and the assertions check the flags it leaves.
  logic [47:0] entries[$];
  logic order_bad;
  logic level_bad;
  logic [47:0] head_seen;
  logic [47:0] head_expect;
  int hidden;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
      order_bad = 1'b0;
      level_bad = 1'b0;
      hidden = 0;
    end else if (seq_clear) begin
      entries.delete();
      order_bad = 1'b0;
      level_bad = 1'b0;
      hidden = 0;
    end else begin
      order_bad = 1'b0;
      level_bad = 32'(det_level) != entries.size();
      hidden = (det_level != 0 && !cfar_det_valid) ? hidden + 1 : 0;
      if (cfar_det_valid && ang_det_ready) begin
        head_seen = det_head;
        head_expect = (entries.size() != 0) ? entries[0] : ~det_head;
        order_bad = head_seen != head_expect;
        if (entries.size() != 0) void'(entries.pop_front());
      end
      if (det_push) entries.push_back(det_entry);
    end
  end

  // Detections leave in push order, each once, a held one is shown within 3 cycles, and the
  // level counts every one held
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else $error("wf_rdr_det_fifo_chk: detection %012h taken, expected %012h", head_seen,
              head_expect);

  a_shown :
  assert property (@(posedge clk) disable iff (!rst_n) hidden <= 3)
  else $error("wf_rdr_det_fifo_chk: detection held %0d cycles before it was shown", hidden);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) !level_bad)
  else $error("wf_rdr_det_fifo_chk: FIFO level differs from the detections held");

endmodule

bind wf_rdr_cfar wf_rdr_det_fifo_chk u_wf_rdr_det_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_clear     (seq_clear),
    .det_push      (det_push),
    .det_entry     (det_entry),
    .cfar_det_valid(cfar_det_valid),
    .ang_det_ready (ang_det_ready),
    .det_head      (det_head),
    .det_level     (det_level)
);
