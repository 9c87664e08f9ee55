// Radar cube checker

module wf_rdr_cube_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_clear,
    input logic         seq_range_start,
    input logic         seq_doppler_start,
    input logic [  5:0] d_last,
    input logic [  2:0] chans,
    input logic         wr_valid_s2,
    input logic [  2:0] wr_bank_s2,
    input logic         dop_read,
    input logic [  9:0] dop_col,
    input logic         dop_take_credit,
    input logic [  1:0] dop_credits,
    input logic         ang_cube_rd_valid,
    input logic [  2:0] ang_first,
    input logic [  7:0] bank_men,
    input logic [  7:0] bank_wen,
    input logic [ 79:0] bank_addr_in,
    input logic [255:0] bank_din_in,
    input logic         range_active,
    input logic         doppler_active,
    input logic [ 13:0] wr_total,
    input logic         cube_range_done,
    input logic         cube_doppler_done,
    input logic         cube_dop_valid,
    input logic [  5:0] cube_dop_k,
    input logic         cube_ang_valid,
    input logic         cube_busy
);

  localparam int BANKS = 8;

  // Note a reset since the last edge. The unit runs on a gated clock, which may not tick
  // while rst_n is low, so disable iff alone can miss a reset between two edges.
  logic rst_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 1'b1;
    else rst_seen <= 1'b0;
  end

  // Requests on each bank in this cycle
  logic [BANKS-1:0] wr_hit;
  logic [BANKS-1:0] dop_hit;
  logic [BANKS-1:0] ang_hit;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_hit[b]  = wr_valid_s2 && (wr_bank_s2 == 3'(b));
      dop_hit[b] = dop_read && (dop_col[2:0] == 3'(b));
      ang_hit[b] = ang_cube_rd_valid && ({1'b0, 3'(3'(b) - ang_first)} < {1'b0, chans});
    end
  end

  // One access per bank and cycle
  a_write_not_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) (wr_hit & dop_hit) == '0)
  else $error("wf_rdr_cube_chk: Doppler write-back on bank %0d while it is read", wr_bank_s2);

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      ((wr_hit & ang_hit) == '0) && ((dop_hit & ang_hit) == '0))
  else $error("wf_rdr_cube_chk: two accesses on one bank");

  // Idle banks keep their inputs
  logic [ 79:0] addr_prev;
  logic [255:0] din_prev;
  logic         prev_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
    end else begin
      prev_valid <= 1'b1;
      addr_prev  <= bank_addr_in;
      din_prev   <= bank_din_in;
      for (int b = 0; b < BANKS; b++) begin
        if (prev_valid && !bank_men[b] &&
            (bank_addr_in[b*10+:10] != addr_prev[b*10+:10] ||
             bank_din_in[b*32+:32] != din_prev[b*32+:32]))
          $error("wf_rdr_cube_chk: inputs of sleeping bank %0d changed", b);
      end
    end
  end

  a_wen_needs_men :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) (bank_wen & ~bank_men) == '0)
  else $error("wf_rdr_cube_chk: write without memory enable");

  // Take a row credit only when one is held
  a_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) dop_take_credit |-> dop_credits != 2'd0)
  else $error("wf_rdr_cube_chk: row credit taken with none held");

  a_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) dop_credits <= 2'd2)
  else $error("wf_rdr_cube_chk: %0d row credits held", dop_credits);

  // Read latency of two cycles
  a_ang_latency :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || seq_clear)
      ang_cube_rd_valid |=> ##1 cube_ang_valid)
  else $error("wf_rdr_cube_chk: angle read not answered two cycles later");

  a_ang_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) cube_ang_valid |-> $past(
      ang_cube_rd_valid, 2
  ))
  else $error("wf_rdr_cube_chk: angle data without a read");

  a_dop_latency :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || seq_clear)
      dop_read |=> ##1 cube_dop_valid)
  else $error("wf_rdr_cube_chk: Doppler read not answered two cycles later");

  // Stream each column without a gap, chirps in order
  a_dop_column :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || seq_clear)
      cube_dop_valid && (cube_dop_k != d_last) |=> cube_dop_valid && (cube_dop_k == $past(
      cube_dop_k
  ) + 6'd1))
  else $error("wf_rdr_cube_chk: gap or skip inside a Doppler column");

  a_dop_first :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || seq_clear)
      cube_dop_valid && !$past(cube_dop_valid) |-> cube_dop_k == 6'd0)
  else $error("wf_rdr_cube_chk: Doppler column starts at chirp %0d", cube_dop_k);

  // End each pass once, after exactly C RB D writes
  int writes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes <= 0;
    end else if (seq_clear || seq_range_start || seq_doppler_start) begin
      writes <= 0;
    end else begin
      writes <= writes + int'(wr_valid_s2);
      if ((cube_range_done || cube_doppler_done) && writes != int'(wr_total))
        $error("wf_rdr_cube_chk: pass ended after %0d of %0d writes", writes, wr_total);
      if (wr_valid_s2 && !range_active && !doppler_active)
        $error("wf_rdr_cube_chk: cube write outside the range and Doppler passes");
      if (cube_range_done && cube_doppler_done)
        $error("wf_rdr_cube_chk: both passes ended in one cycle");
    end
  end

  // Keep the clock while work is held
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      (range_active || doppler_active || cube_dop_valid || cube_ang_valid || cube_range_done ||
       cube_doppler_done || wr_valid_s2) |-> cube_busy)
  else $error("wf_rdr_cube_chk: work held with cube_busy low");

endmodule

bind wf_rdr_cube wf_rdr_cube_chk u_wf_rdr_cube_chk (
    .bank_addr_in({
      g_bank[7].addr,
      g_bank[6].addr,
      g_bank[5].addr,
      g_bank[4].addr,
      g_bank[3].addr,
      g_bank[2].addr,
      g_bank[1].addr,
      g_bank[0].addr
    }),
    .bank_din_in({
      g_bank[7].din,
      g_bank[6].din,
      g_bank[5].din,
      g_bank[4].din,
      g_bank[3].din,
      g_bank[2].din,
      g_bank[1].din,
      g_bank[0].din
    }),
    .*
);
