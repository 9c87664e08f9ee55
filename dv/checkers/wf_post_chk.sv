// Post-processor checker

module wf_post_chk (
    clk,
    rst_n,
    cmd_clear,
    post_idle,
    opf_pass_valid,
    opf_pass,
    post_pass_ready,
    arr_drain_valid,
    post_drain_ack,
    post_wr_valid,
    post_wr_addr,
    post_wr_data,
    spad_post_wr_ready,
    spad_post_wr_done,
    tok_act_use,
    tok_act_full,
    post_act_fill,
    post_layer_done,
    post_layer_done_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = SPAD_ACT_BANKS;
  localparam integer RING = 32;

  input wire clk;
  input wire rst_n;
  input wire cmd_clear;
  input wire post_idle;
  input wire opf_pass_valid;
  input wire [PASS_W-1:0] opf_pass;
  input wire post_pass_ready;
  input wire arr_drain_valid;
  input wire post_drain_ack;
  input wire [BANKS-1:0] post_wr_valid;
  input wire [BANKS*SPAD_ACT_AW-1:0] post_wr_addr;
  input wire [BANKS*SPAD_WORD_W-1:0] post_wr_data;
  input wire [BANKS-1:0] spad_post_wr_ready;
  input wire [BANKS-1:0] spad_post_wr_done;
  input wire [SPAD_ACT_SLOTS*SPAD_TICKET_W-1:0] tok_act_use;
  input wire [SPAD_ACT_SLOTS-1:0] tok_act_full;
  input wire [SPAD_ACT_SLOTS-1:0] post_act_fill;
  input wire post_layer_done;
  input wire [NPU_TAG_W-1:0] post_layer_done_tag;

  // Check the handshakes
  a_pass_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      opf_pass_valid && !post_pass_ready |=> opf_pass_valid && $stable(
      opf_pass
  ))
  else $error("wf_post_chk: pass record changed while waiting");

  a_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n) post_drain_ack |-> arr_drain_valid)
  else $error("wf_post_chk: drain acknowledged while not valid");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) post_drain_ack |=> !post_drain_ack)
  else $error("wf_post_chk: drain acknowledge longer than one cycle");

  a_fill_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(post_act_fill))
  else $error("wf_post_chk: fill pulses on two slots");

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      a_write_stable :
      assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
          post_wr_valid[bank] && !spad_post_wr_ready[bank] |=> post_wr_valid[bank]
          && $stable(
          post_wr_addr[bank*SPAD_ACT_AW+:SPAD_ACT_AW]
      ) && $stable(
          post_wr_data[bank*SPAD_WORD_W+:SPAD_WORD_W]
      ))
      else $error("wf_post_chk: bank %0d write changed while waiting", bank);
    end
  endgenerate

  // Track pass records in flight
  // The ring holds passes from the oldest one still writing to the newest
  // record. Passes that end a fill or a layer move to their own queues when
  // they close, because their pulses can come much later.
  reg [PASS_OUT_SLOT_W-1:0] ring_slot[0:RING-1];
  reg [PASS_OUT_TICKET_W-1:0] ring_ticket[0:RING-1];
  reg [PASS_TAG_W-1:0] ring_tag[0:RING-1];
  reg ring_fill[0:RING-1];
  reg ring_layer_last[0:RING-1];
  integer ring_words[0:RING-1];
  integer ring_taken[0:RING-1];
  integer records;
  integer acks;
  integer write_pass;
  integer bank_written[0:BANKS-1];
  integer bank_done[0:BANKS-1];
  bit pass_words[int];
  integer fill_queue[$];
  integer fill_slots[$];
  integer fill_targets[$];
  integer layer_queue[$];
  integer layer_tags[$];
  integer layer_targets[$];

  // Count the words a record must write
  function automatic integer record_words(input [PASS_W-1:0] record);
    integer pixels;
    integer cols;
    integer rows;
    cols = record[PASS_NCOLS_LSB+:PASS_NCOLS_W];
    rows = record[PASS_NROWS_LSB+:PASS_NROWS_W];
    if (record[PASS_POOL_LSB]) pixels = (rows == 2) ? cols / 2 : 0;
    else pixels = cols * rows;
    if (record[PASS_OUT16_LSB] && record[PASS_NF_LSB+:PASS_NF_W] > 4) record_words = 2 * pixels;
    else record_words = pixels;
  endfunction

  // Close exhausted passes and note the bank counts they need
  task automatic close_passes();
    integer bank_index;
    integer entry;
    while (write_pass < records && ring_taken[write_pass%RING] == ring_words[write_pass%RING]) begin
      entry = write_pass % RING;
      if (ring_fill[entry]) begin
        fill_queue.push_back(write_pass);
        fill_slots.push_back(ring_slot[entry]);
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          fill_targets.push_back(bank_written[bank_index]);
        end
      end
      if (ring_layer_last[entry]) begin
        layer_queue.push_back(write_pass);
        layer_tags.push_back(ring_tag[entry]);
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          layer_targets.push_back(bank_written[bank_index]);
        end
      end
      write_pass = write_pass + 1;
      pass_words.delete();
    end
  endtask

  integer index;
  integer slot;
  integer key;
  integer pass;
  integer target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records = 0;
      acks = 0;
      write_pass = 0;
      for (index = 0; index < BANKS; index = index + 1) begin
        bank_written[index] = 0;
        bank_done[index] = 0;
      end
      pass_words.delete();
      fill_queue.delete();
      fill_slots.delete();
      fill_targets.delete();
      layer_queue.delete();
      layer_tags.delete();
      layer_targets.delete();
    end else if (cmd_clear) begin
      // Drop queued records
      // A clear only comes when idle, so every drained pass has finished.
      records = acks;
      write_pass = acks;
      pass_words.delete();
      while (fill_queue.size() != 0 && fill_queue[$] >= acks) begin
        void'(fill_queue.pop_back());
        void'(fill_slots.pop_back());
        for (index = 0; index < BANKS; index = index + 1) void'(fill_targets.pop_back());
      end
      while (layer_queue.size() != 0 && layer_queue[$] >= acks) begin
        void'(layer_queue.pop_back());
        void'(layer_tags.pop_back());
        for (index = 0; index < BANKS; index = index + 1) void'(layer_targets.pop_back());
      end
    end else begin
      // Accept records
      if (opf_pass_valid && post_pass_ready) begin
        if (records - write_pass >= RING) $error("wf_post_chk: record ring overflow");
        ring_slot[records%RING] = opf_pass[PASS_OUT_SLOT_LSB+:PASS_OUT_SLOT_W];
        ring_ticket[records%RING] = opf_pass[PASS_OUT_TICKET_LSB+:PASS_OUT_TICKET_W];
        ring_tag[records%RING] = opf_pass[PASS_TAG_LSB+:PASS_TAG_W];
        ring_fill[records%RING] = opf_pass[PASS_FILL_LSB];
        ring_layer_last[records%RING] = opf_pass[PASS_LAYER_LAST_LSB];
        ring_words[records%RING] = record_words(opf_pass);
        ring_taken[records%RING] = 0;
        records = records + 1;
      end
      if (post_drain_ack) begin
        if (acks >= records) $error("wf_post_chk: drain acknowledged with no record");
        acks = acks + 1;
      end
      close_passes();

      // Attribute writes to the oldest open pass
      for (index = 0; index < BANKS; index = index + 1) begin
        if (post_wr_valid[index] && spad_post_wr_ready[index]) begin
          close_passes();
          if (write_pass >= records) begin
            $error("wf_post_chk: write on bank %0d with no pass left", index);
          end else begin
            pass = write_pass % RING;
            slot = ring_slot[pass];
            if (tok_act_use[slot*SPAD_TICKET_W+:SPAD_TICKET_W] != ring_ticket[pass] || tok_act_full[slot])
              $error("wf_post_chk: write to slot %0d before its claim", slot);
            key = index * (1 << SPAD_ACT_AW) + post_wr_addr[index*SPAD_ACT_AW+:SPAD_ACT_AW];
            if (pass_words.exists(key))
              $error(
                  "wf_post_chk: bank %0d address %0d written twice in one pass",
                  index,
                  post_wr_addr[index*SPAD_ACT_AW+:SPAD_ACT_AW]
              );
            pass_words[key] = 1'b1;
            ring_taken[pass] = ring_taken[pass] + 1;
            bank_written[index] = bank_written[index] + 1;
          end
        end
        if (spad_post_wr_done[index]) bank_done[index] = bank_done[index] + 1;
        if (bank_written[index] - bank_done[index] > SPAD_WQ_DEPTH + 1)
          $error("wf_post_chk: bank %0d has more writes outstanding than its queue holds", index);
      end
      close_passes();

      // Check fill pulses
      if (post_act_fill != 0) begin
        if (fill_queue.size() == 0) begin
          $error("wf_post_chk: fill before a fill pass wrote all its words");
        end else begin
          pass = fill_queue.pop_front();
          slot = fill_slots.pop_front();
          if (post_act_fill != (1 << slot)) $error("wf_post_chk: fill on the wrong slot");
          if (pass >= acks) $error("wf_post_chk: fill before pass %0d drained", pass);
          for (index = 0; index < BANKS; index = index + 1) begin
            target = fill_targets.pop_front();
            if (bank_done[index] < target)
              $error("wf_post_chk: fill before bank %0d finished pass %0d", index, pass);
          end
        end
      end

      // Check layer pulses
      if (post_layer_done) begin
        if (layer_queue.size() == 0) begin
          $error("wf_post_chk: layer done before a last pass wrote all its words");
        end else begin
          pass = layer_queue.pop_front();
          if (post_layer_done_tag != layer_tags.pop_front())
            $error("wf_post_chk: layer done tag differs");
          if (pass >= acks) $error("wf_post_chk: layer done before pass %0d drained", pass);
          for (index = 0; index < BANKS; index = index + 1) begin
            target = layer_targets.pop_front();
            if (bank_done[index] < target)
              $error("wf_post_chk: layer done before bank %0d finished pass %0d", index, pass);
          end
        end
      end

      // Check the idle flag
      if (post_idle) begin
        if (write_pass < acks) $error("wf_post_chk: idle with pass %0d short of words", write_pass);
        for (pass = acks; pass < records && pass <= write_pass; pass = pass + 1) begin
          if (ring_taken[pass%RING] != 0)
            $error("wf_post_chk: idle with words from undrained pass %0d", pass);
        end
        for (index = 0; index < BANKS; index = index + 1) begin
          if (bank_written[index] != bank_done[index])
            $error("wf_post_chk: idle with bank %0d writes outstanding", index);
        end
      end
    end
  end

endmodule

bind wf_post wf_post_chk u_post_chk (.*);

// Post-processor write stage checker

module wf_post_out_chk #(
    parameter integer SKID_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire cmd_clear,
    input wire out_valid,
    input wire out_free,
    input wire out_advance,
    input wire out_valid_s14,
    input wire skid_valid,
    input wire [SKID_W-1:0] skid_data,
    input wire [SKID_W-1:0] skid_in
);

  // Check the skid buffer
  a_skid_catch :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      !skid_valid && out_valid && !out_free |=> skid_valid && skid_data == $past(
      skid_in
  ))
  else $error("wf_post_out_chk: pixel behind a held write stage was not caught");

  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      skid_valid && !out_free |=> skid_valid && $stable(
      skid_data
  ))
  else $error("wf_post_out_chk: caught pixel changed while the write stage held");

  a_skid_drain :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_clear)
      skid_valid && out_free |=> !skid_valid && out_valid_s14)
  else $error("wf_post_out_chk: caught pixel not passed to the write stage");

  a_stall_registered :
  assert property (@(posedge clk) disable iff (!rst_n) out_advance == !skid_valid)
  else $error("wf_post_out_chk: pipeline enable differs from the skid flag");

endmodule

bind wf_post_out wf_post_out_chk #(.SKID_W(SKID_W)) u_out_chk (.*);
