// Activation slot use checker

module wf_cmd_hold_chk #(
    parameter int TAG_BITS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                flush,
    input logic                start_valid,
    input logic [TAG_BITS-1:0] start_tag,
    input logic [         1:0] start_in_a,
    input logic [         1:0] start_in_b,
    input logic [         1:0] start_out_a,
    input logic [         1:0] start_out_b,
    input logic                start_in_dbl,
    input logic                start_out_dbl,
    input logic                start_cas_in,
    input logic                start_cas_out,
    input logic                end_go,
    input logic                end_entry,
    input logic                err_valid,
    input logic [TAG_BITS-1:0] err_tag,
    input logic [         3:0] slot_use
);

  // Layers from their start to their end, one per entry
  logic [1:0] running;
  logic [3:0] names[2];
  logic [1:0] cas_in;
  logic [1:0] in_a[2];

  // Cascaded maps kept for the layer that follows their producer
  logic [3:0] held;
  logic [TAG_BITS-1:0] consumer[4];

  logic [3:0] start_names;
  logic [TAG_BITS-1:0] consumer_gap[4];
  logic [3:0] consumer_lost;
  logic [3:0] expected;

  always_comb begin
    start_names = (4'b0001 << start_in_a) | (4'b0001 << start_out_a);
    if (start_in_dbl) start_names |= 4'b0001 << start_in_b;
    if (start_out_dbl) start_names |= 4'b0001 << start_out_b;

    // A consumer at or after the recorded error never ends
    for (int slot = 0; slot < 4; slot++) begin
      consumer_gap[slot]  = consumer[slot] - err_tag;
      consumer_lost[slot] = err_valid && !consumer_gap[slot][TAG_BITS-1];
    end

    expected = held;
    for (int entry = 0; entry < 2; entry++) if (running[entry]) expected |= names[entry];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= '0;
      held    <= '0;
    end else if (clr) begin
      running <= '0;
      held    <= '0;
    end else begin
      logic [3:0] held_next;

      // No consumer starts once the flush of a drain or an abort begins
      held_next = flush ? 4'b0000 : held & ~consumer_lost;
      if (end_go) begin
        running[end_entry] <= 1'b0;
        if (cas_in[end_entry]) held_next[in_a[end_entry]] = 1'b0;
      end
      if (start_valid) begin
        running[start_tag[0]] <= 1'b1;
        if (start_cas_out && !flush) held_next[start_out_a] = 1'b1;
      end
      held <= held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      names[start_tag[0]]  <= start_names;
      cas_in[start_tag[0]] <= start_cas_in;
      in_a[start_tag[0]]   <= start_in_a;
      if (start_cas_out) consumer[start_out_a] <= start_tag + 1'b1;
    end
  end

  // A slot is in use exactly while a running layer names it or its map waits for a consumer
  a_slot_use :
  assert property (@(posedge clk) disable iff (!rst_n || clr) slot_use == expected)
  else $error("activation slots in use %b where running layers and kept maps give %b", slot_use, expected);

endmodule

bind wf_cmd_stat wf_cmd_hold_chk #(
    .TAG_BITS(NPU_TAG_W)
) u_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clr          (clr),
    .flush        (flush),
    .start_valid  (start_valid),
    .start_tag    (start_tag),
    .start_in_a   (start_in_a),
    .start_in_b   (start_in_b),
    .start_out_a  (start_out_a),
    .start_out_b  (start_out_b),
    .start_in_dbl (start_ctx[LCTX_IN_DBL_LSB]),
    .start_out_dbl(start_ctx[LCTX_OUT_DBL_LSB]),
    .start_cas_in (start_ctx[LCTX_CAS_IN_LSB]),
    .start_cas_out(start_cas_out),
    .end_go       (end_go),
    .end_entry    (end_ptr),
    .err_valid    (err_valid),
    .err_tag      (err_tag),
    .slot_use     (slot_use)
);
