// PE and PE array checkers

module wf_pe_chk #(
    parameter int LANES  = 16,
    parameter int BINS   = 31,
    parameter int CNT_W  = 8,
    parameter int WINDOW = 8,
    parameter int ACC_W  = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cmd_clear,
    input logic                     tenc_cyc_valid,
    input logic                     arr_pe_mask,
    input logic [        LANES-1:0] pe_prod_valid,
    input logic [ CNT_W*2*BINS-1:0] hist_plane_s2,
    input logic                     hist_any_s2,
    input logic                     arr_flush_s2,
    input logic [2*CNT_W*ACC_W-1:0] tree_grp_s2,
    input logic                     tree_valid_s4,
    input logic [        ACC_W-1:0] tree_sum_s4,
    input logic                     arr_acc_s4,
    input logic                     arr_last_s4,
    input logic [        ACC_W-1:0] pe_acc0,
    input logic [        ACC_W-1:0] pe_acc1
);

  localparam int SLOTS = 2 * BINS;
  localparam int GROUPS = CNT_W;
  localparam int WIDE_W = ACC_W + CNT_W;
  localparam int MAX_COUNT = LANES * WINDOW;

  logic [CNT_W*SLOTS-1:0] plane_prev;
  logic                   flush_prev;
  logic                   clear_prev;
  logic                   history;

  // Loop bounds are kept in variables so that these loops stay loops in the
  // simulator and the checker does not grow every PE instance.
  int                     slot_total = SLOTS;
  int                     group_words = 2 * GROUPS;

  function automatic int bin_count(logic [CNT_W*SLOTS-1:0] planes, int slot);
    int count;
    count = 0;
    for (int plane = 0; plane < CNT_W; plane++) count += int'(planes[plane*SLOTS+slot]) << plane;
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history    <= 1'b0;
      flush_prev <= 1'b0;
      clear_prev <= 1'b0;
    end else begin
      history    <= 1'b1;
      flush_prev <= arr_flush_s2;
      clear_prev <= cmd_clear;
    end
  end

  always_ff @(posedge clk) plane_prev <= hist_plane_s2;

  // Check bins stay in range and group entries stay apart
  always @(posedge clk) begin
    if (rst_n) begin
      logic [WIDE_W-1:0] entry_sum  [2*GROUPS];
      logic [WIDE_W-1:0] entry_or   [2*GROUPS];
      logic              over_bound;
      logic              wrapped;
      over_bound = 1'b0;
      wrapped    = 1'b0;
      for (int word = 0; word < group_words; word++) begin
        entry_sum[word] = '0;
        entry_or[word]  = '0;
      end

      for (int slot = 0; slot < slot_total; slot++) begin
        int exponent;
        int word;
        int count;
        exponent = slot % BINS;
        word     = (slot / BINS) * GROUPS + exponent % GROUPS;
        count    = bin_count(hist_plane_s2, slot);
        entry_sum[word] += WIDE_W'(count) << exponent;
        entry_or[word] |= WIDE_W'(count) << exponent;
        if (count > MAX_COUNT) over_bound = 1'b1;
        if (history && !flush_prev && !clear_prev && count < bin_count(plane_prev, slot))
          wrapped = 1'b1;
      end

      a_bin_bound :
      assert (!over_bound)
      else $error("wf_pe_chk: a histogram bin passed %0d", MAX_COUNT);
      a_bin_no_wrap :
      assert (!wrapped)
      else $error("wf_pe_chk: a histogram bin wrapped");

      for (int word = 0; word < group_words; word++) begin
        a_group_disjoint :
        assert (entry_sum[word] == entry_or[word])
        else $error("wf_pe_chk: entries overlap in group word %0d", word);
        a_group_word :
        assert (tree_grp_s2[word*ACC_W+:ACC_W] == entry_sum[word][ACC_W-1:0])
        else $error("wf_pe_chk: group word %0d is not the sum of its entries", word);
      end
    end
  end

  // Check masked lanes stay idle
  a_mask_honored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tenc_cyc_valid || !arr_pe_mask) |-> (pe_prod_valid == '0));

  a_hist_any :
  assert property (@(posedge clk) disable iff (!rst_n) !hist_any_s2 |-> (hist_plane_s2 == '0));

  // Check accumulators wrap modulo 2^32
  logic [ACC_W-1:0] acc0_sum;
  logic [ACC_W-1:0] acc1_sum;
  logic [2*ACC_W:0] acc_state;
  logic             add0_pending;
  logic             add1_pending;
  logic [ACC_W-1:0] acc0_expect;
  logic [ACC_W-1:0] acc1_expect;

  assign acc0_sum  = pe_acc0 + tree_sum_s4;
  assign acc1_sum  = pe_acc1 + tree_sum_s4;
  assign acc_state = {pe_acc0, pe_acc1, tree_valid_s4};

  // Hold the expected sums in the model instead of $past. The PE clock is
  // gated off through a reset, so a pending add must be dropped by the reset
  // itself and never by a later clock edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add0_pending <= 1'b0;
      add1_pending <= 1'b0;
    end else begin
      add0_pending <= tree_valid_s4 && !arr_acc_s4 && !arr_last_s4 && !cmd_clear;
      add1_pending <= tree_valid_s4 && arr_acc_s4 && !arr_last_s4 && !cmd_clear;
    end
  end

  always_ff @(posedge clk) begin
    acc0_expect <= (tree_valid_s4 && !arr_acc_s4) ? acc0_sum : pe_acc0;
    acc1_expect <= (tree_valid_s4 && arr_acc_s4) ? acc1_sum : pe_acc1;
  end

  a_acc0_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      add0_pending |-> (pe_acc0 == acc0_expect) && (pe_acc1 == acc1_expect));

  a_acc1_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      add1_pending |-> (pe_acc1 == acc1_expect) && (pe_acc0 == acc0_expect));

  a_acc_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arr_last_s4 || cmd_clear) |=> (pe_acc0 == '0) && (pe_acc1 == '0));

  a_acc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(acc_state));

endmodule

module wf_pe_array_chk #(
    parameter int ROWS = 8,
    parameter int COLS = 8,
    parameter int WINDOW = 8,
    parameter int ACC_W = 32,
    parameter int PASS_DEPTH = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cmd_clear,
    input logic                         tenc_cyc_valid,
    input logic                         tenc_cyc_flush,
    input logic                         tenc_cyc_last,
    input logic [             ROWS-1:0] tenc_row_mask,
    input logic [             COLS-1:0] tenc_col_mask,
    input logic                         arr_copy,
    input logic                         arr_drain_valid,
    input logic [ROWS*COLS*2*ACC_W-1:0] arr_drain_data,
    input logic [ROWS*COLS*2*ACC_W-1:0] pe_drain_next,
    input logic                         post_drain_ack
);

  localparam int PES = ROWS * COLS;
  localparam int PE_W = 2 * ACC_W;

  logic [$clog2(WINDOW+1)-1:0] window_cycles;
  logic                        pass_open;
  logic [             PES-1:0] pass_used;
  logic [             PES-1:0] cycle_used;
  logic [             PES-1:0] pass_record   [PASS_DEPTH];
  int                          record_count;
  logic [             PES-1:0] acc_dirty;
  logic [             PES-1:0] acc_nonzero;

  // Check drain handshake
  a_copy_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_copy |-> (!arr_drain_valid || post_drain_ack))
  else $error("wf_pe_array_chk: drain copy overwrote a valid drain");

  // verilog_format: off
  a_drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arr_drain_valid && !arr_copy) |=> $stable(arr_drain_data));
  // verilog_format: on

  a_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n) post_drain_ack |-> arr_drain_valid);

  // Check window framing from the term encoder
  a_last_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tenc_cyc_valid && tenc_cyc_last) |-> tenc_cyc_flush);

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tenc_cyc_valid && window_cycles == WINDOW - 1) |-> tenc_cyc_flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cycles <= '0;
    end else if (cmd_clear) begin
      window_cycles <= '0;
    end else if (tenc_cyc_valid) begin
      window_cycles <= tenc_cyc_flush ? '0 : window_cycles + 1'b1;
    end
  end

  // Collect the PEs each pass used
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        cycle_used[row*COLS+col]  = tenc_row_mask[row] & tenc_col_mask[col];
        acc_nonzero[row*COLS+col] = pe_drain_next[(row*COLS+col)*PE_W+:PE_W] != '0;
      end
    end
  end

  // Check masked PEs keep zero accumulators through their pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open    <= 1'b0;
      pass_used    <= '0;
      record_count <= 0;
      acc_dirty    <= '0;
    end else if (cmd_clear) begin
      pass_open    <= 1'b0;
      pass_used    <= '0;
      record_count <= 0;
      acc_dirty    <= '0;
    end else begin
      logic [PES-1:0] used;
      int count;
      count = record_count;
      used  = (pass_open ? pass_used : '0) | cycle_used;

      if (arr_copy) begin
        a_record :
        assert (count > 0)
        else $error("wf_pe_array_chk: drain copy without a finished pass");
        if (count > 0) begin
          a_masked_zero :
          assert (((acc_dirty | acc_nonzero) & ~pass_record[0]) == '0)
          else
            $error(
                "wf_pe_array_chk: masked PE accumulated (%h)",
                (acc_dirty | acc_nonzero) & ~pass_record[0]
            );
          for (int idx = 0; idx < PASS_DEPTH - 1; idx++) pass_record[idx] <= pass_record[idx+1];
          count = count - 1;
        end
        acc_dirty <= '0;
      end else begin
        acc_dirty <= acc_dirty | acc_nonzero;
      end

      if (tenc_cyc_valid) begin
        if (tenc_cyc_last) begin
          a_record_room :
          assert (count < PASS_DEPTH)
          else $error("wf_pe_array_chk: too many passes in flight");
          if (count < PASS_DEPTH) begin
            pass_record[count] <= used;
            count = count + 1;
          end
          pass_open <= 1'b0;
        end else begin
          pass_open <= 1'b1;
          pass_used <= used;
        end
      end
      record_count <= count;
    end
  end

endmodule

bind wf_pe wf_pe_chk #(
    .LANES (NPU_LANES),
    .BINS  (NPU_HIST_BINS),
    .CNT_W (NPU_HIST_CNT_W),
    .WINDOW(NPU_HIST_WINDOW),
    .ACC_W (NPU_ACC_W)
) u_pe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_clear     (cmd_clear),
    .tenc_cyc_valid(tenc_cyc_valid),
    .arr_pe_mask   (arr_pe_mask),
    .pe_prod_valid (pe_prod_valid),
    .hist_plane_s2 (hist_plane_s2),
    .hist_any_s2   (hist_any_s2),
    .arr_flush_s2  (arr_flush_s2),
    .tree_grp_s2   (u_addtree.tree_grp_s2),
    .tree_valid_s4 (tree_valid_s4),
    .tree_sum_s4   (tree_sum_s4),
    .arr_acc_s4    (arr_acc_s4),
    .arr_last_s4   (arr_last_s4),
    .pe_acc0       (pe_acc0),
    .pe_acc1       (pe_acc1)
);

bind wf_pe_array wf_pe_array_chk #(
    .ROWS  (NPU_ROWS),
    .COLS  (NPU_COLS),
    .WINDOW(NPU_HIST_WINDOW),
    .ACC_W (NPU_ACC_W)
) u_pe_array_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_clear      (cmd_clear),
    .tenc_cyc_valid (tenc_cyc_valid),
    .tenc_cyc_flush (tenc_cyc_flush),
    .tenc_cyc_last  (tenc_cyc_last),
    .tenc_row_mask  (tenc_row_mask),
    .tenc_col_mask  (tenc_col_mask),
    .arr_copy       (arr_copy),
    .arr_drain_valid(arr_drain_valid),
    .arr_drain_data (arr_drain_data),
    .pe_drain_next  (pe_drain_next),
    .post_drain_ack (post_drain_ack)
);
