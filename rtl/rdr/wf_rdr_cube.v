// Radar cube memory

module wf_rdr_cube (
    clk,
    rst_n,
    seq_desc,
    seq_clear,
    seq_range_start,
    seq_doppler_start,
    fft_out_valid,
    fft_out_re,
    fft_out_im,
    fft_out_bin,
    fft_out_tag,
    cube_range_done,
    cube_doppler_done,
    cube_dop_valid,
    cube_dop_data,
    cube_dop_k,
    cube_dop_tag,
    pow_row_free,
    ang_cube_rd_valid,
    ang_cube_rd_r,
    ang_cube_rd_d,
    cube_ang_valid,
    cube_ang_data,
    cube_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // Only the SHAPE word is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDR_DESC_W-1:0] seq_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_clear;
  input wire seq_range_start;
  input wire seq_doppler_start;
  input wire fft_out_valid;
  input wire [RDR_PART_W-1:0] fft_out_re;
  input wire [RDR_PART_W-1:0] fft_out_im;
  input wire [RDR_BIN_W-1:0] fft_out_bin;
  // The tag bits between the channel and the chirp or range bin are 0
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDR_TAG_W-1:0] fft_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cube_range_done;
  output reg cube_doppler_done;
  output reg cube_dop_valid;
  output wire [RDR_SAMPLE_W-1:0] cube_dop_data;
  output reg [RDR_CHIRP_W-1:0] cube_dop_k;
  output reg [RDR_TAG_W-1:0] cube_dop_tag;
  input wire pow_row_free;
  input wire ang_cube_rd_valid;
  input wire [RDR_RANGE_W-1:0] ang_cube_rd_r;
  input wire [RDR_DOPPLER_W-1:0] ang_cube_rd_d;
  output reg cube_ang_valid;
  output wire [RDR_CMAX*RDR_SAMPLE_W-1:0] cube_ang_data;
  output wire cube_busy;

  localparam integer SHAPE_LSB = 32 * RDR_W_SHAPE;
  localparam integer ROW_W = RDR_BANK_ADDR_W;
  localparam integer COUNT_W = 14;
  localparam integer GROUP_W = RDR_COL_W - RDR_BANK_W;
  localparam [1:0] CREDITS_START = 2'd2;
  localparam [COUNT_W-1:0] COL_LAG = RDR_BANKS[COUNT_W-1:0];

  integer bank_index;
  integer chan_index;
  genvar bank;

  // Frame shape
  wire [RDR_LOG2_W-1:0] log2d = seq_desc[SHAPE_LSB+RDR_SHAPE_LOG2D_LSB+:RDR_LOG2_W];
  wire [RDR_SHAPE_C_W-1:0] chans = seq_desc[SHAPE_LSB+RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W];
  wire [RDR_LOG2_W-1:0] log2rb = seq_desc[SHAPE_LSB+RDR_SHAPE_LOG2RB_LSB+:RDR_LOG2_W];

  // Column of range bin r and channel c, r C + c, built from shifts of r
  function automatic [RDR_COL_W-1:0] column(input [RDR_RANGE_W-1:0] r, input [RDR_CHAN_W-1:0] c,
                                            input [RDR_SHAPE_C_W-1:0] n);
    reg [RDR_COL_W-1:0] r_wide;
    reg [RDR_COL_W-1:0] c_wide;
    begin
      r_wide = {{(RDR_COL_W - RDR_RANGE_W) {1'b0}}, r};
      c_wide = {{(RDR_COL_W - RDR_CHAN_W) {1'b0}}, c};
      case (n)
        3'd2: column = {r_wide[RDR_COL_W-2:0], c[0]};
        3'd3: column = r_wide + {r_wide[RDR_COL_W-2:0], 1'b0} + c_wide;
        3'd4: column = {r_wide[RDR_COL_W-3:0], c};
        default: column = r_wide;
      endcase
    end
  endfunction

  // Bank row of column group g and chirp or Doppler bin k, g D + k
  function automatic [ROW_W-1:0] bank_row(input [GROUP_W-1:0] g, input [RDR_CHIRP_W-1:0] k,
                                          input [RDR_LOG2_W-1:0] shift);
    reg [ROW_W-1:0] g_wide;
    begin
      g_wide   = {{(ROW_W - GROUP_W) {1'b0}}, g};
      bank_row = (g_wide << shift) | {{(ROW_W - RDR_CHIRP_W) {1'b0}}, k};
    end
  endfunction

  // Sample count of a pass, C RB D
  wire [COUNT_W-1:0] pass_unit = {{(COUNT_W - 1) {1'b0}}, 1'b1} << (log2rb + log2d);
  wire [COUNT_W-1:0] pass_total = (chans[0] ? pass_unit : {COUNT_W{1'b0}}) +
      (chans[1] ? {pass_unit[COUNT_W-2:0], 1'b0} : {COUNT_W{1'b0}}) +
      (chans[2] ? {pass_unit[COUNT_W-3:0], 2'b00} : {COUNT_W{1'b0}});

  // Pass state
  reg range_active;
  reg doppler_active;
  reg [COUNT_W-1:0] wr_total;
  reg [COUNT_W-1:0] wr_count;

  // Register the transform output of the running pass
  reg wr_valid_s1;
  reg [RDR_RANGE_W-1:0] wr_r_s1;
  reg [RDR_CHAN_W-1:0] wr_c_s1;
  reg [RDR_CHIRP_W-1:0] wr_k_s1;
  reg [RDR_SAMPLE_W-1:0] wr_data_s1;

  wire [RDR_BIN_W-1:0] rb_mask = ~({RDR_BIN_W{1'b1}} << log2rb);
  wire range_keep = ((fft_out_bin & ~rb_mask) == {RDR_BIN_W{1'b0}});
  wire wr_take = fft_out_valid && ((range_active && range_keep) || doppler_active);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
      wr_r_s1     <= {RDR_RANGE_W{1'b0}};
      wr_c_s1     <= {RDR_CHAN_W{1'b0}};
      wr_k_s1     <= {RDR_CHIRP_W{1'b0}};
      wr_data_s1  <= {RDR_SAMPLE_W{1'b0}};
    end else begin
      wr_valid_s1 <= wr_take && !seq_clear;
      if (wr_take) begin
        wr_c_s1    <= fft_out_tag[RDR_CHAN_W-1:0];
        wr_data_s1 <= {fft_out_im, fft_out_re};
        if (range_active) begin
          wr_r_s1 <= fft_out_bin;
          wr_k_s1 <= fft_out_tag[8+:RDR_CHIRP_W];
        end else begin
          wr_r_s1 <= fft_out_tag[8+:RDR_RANGE_W];
          wr_k_s1 <= fft_out_bin[RDR_CHIRP_W-1:0];
        end
      end
    end
  end

  // Map the sample to its bank and row
  reg wr_valid_s2;
  reg [RDR_BANK_W-1:0] wr_bank_s2;
  reg [ROW_W-1:0] wr_row_s2;
  reg [RDR_SAMPLE_W-1:0] wr_data_s2;

  wire [RDR_COL_W-1:0] wr_col_s1 = column(wr_r_s1, wr_c_s1, chans);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s2 <= 1'b0;
      wr_bank_s2  <= {RDR_BANK_W{1'b0}};
      wr_row_s2   <= {ROW_W{1'b0}};
      wr_data_s2  <= {RDR_SAMPLE_W{1'b0}};
    end else begin
      wr_valid_s2 <= wr_valid_s1 && !seq_clear;
      if (wr_valid_s1) begin
        wr_bank_s2 <= wr_col_s1[RDR_BANK_W-1:0];
        wr_row_s2  <= bank_row(wr_col_s1[RDR_COL_W-1:RDR_BANK_W], wr_k_s1, log2d);
        wr_data_s2 <= wr_data_s1;
      end
    end
  end

  // Count writes and end the pass on the last one
  wire wr_last = wr_valid_s2 && (wr_count == wr_total - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_active      <= 1'b0;
      doppler_active    <= 1'b0;
      wr_total          <= {COUNT_W{1'b0}};
      wr_count          <= {COUNT_W{1'b0}};
      cube_range_done   <= 1'b0;
      cube_doppler_done <= 1'b0;
    end else if (seq_clear) begin
      range_active      <= 1'b0;
      doppler_active    <= 1'b0;
      wr_count          <= {COUNT_W{1'b0}};
      cube_range_done   <= 1'b0;
      cube_doppler_done <= 1'b0;
    end else begin
      cube_range_done   <= wr_last && range_active;
      cube_doppler_done <= wr_last && doppler_active;
      if (seq_range_start || seq_doppler_start) begin
        range_active   <= seq_range_start;
        doppler_active <= seq_doppler_start;
        wr_total       <= pass_total;
        wr_count       <= {COUNT_W{1'b0}};
      end else if (wr_last) begin
        range_active   <= 1'b0;
        doppler_active <= 1'b0;
        wr_count       <= {COUNT_W{1'b0}};
      end else if (wr_valid_s2) begin
        wr_count <= wr_count + 1'b1;
      end
    end
  end

  // Doppler column reader: columns in order, D reads each
  reg dop_active;
  reg [1:0] dop_credits;
  reg [RDR_RANGE_W-1:0] dop_r;
  reg [RDR_CHAN_W-1:0] dop_c;
  reg [RDR_COL_W-1:0] dop_col;
  reg [RDR_CHIRP_W-1:0] dop_k;
  reg [ROW_W-1:0] dop_base;

  wire [RDR_CHIRP_W-1:0] d_last = ~({RDR_CHIRP_W{1'b1}} << log2d);
  wire [RDR_RANGE_W-1:0] rb_last = rb_mask[RDR_RANGE_W-1:0];
  wire [RDR_CHAN_W-1:0] c_last = chans[RDR_CHAN_W-1:0] - 1'b1;
  reg [COUNT_W-1:0] dop_col_limit;

  // Start a column only once the column eight back has been written, so that a write-back
  // never meets a read in one bank, whatever the transform latency
  wire dop_col_start = (dop_k == {RDR_CHIRP_W{1'b0}});
  wire dop_bin_start = dop_col_start && (dop_c == {RDR_CHAN_W{1'b0}});
  wire dop_col_free = ({{(COUNT_W - RDR_COL_W) {1'b0}}, dop_col} < dop_col_limit);
  wire dop_read = dop_active && (!dop_col_start || dop_col_free) &&
      (!dop_bin_start || (dop_credits != 2'd0));
  wire dop_take_credit = dop_read && dop_bin_start;
  wire dop_col_end = (dop_k == d_last);
  wire dop_chan_end = (dop_c == c_last);
  wire dop_end = dop_col_end && dop_chan_end && (dop_r == rb_last);
  wire [ROW_W-1:0] dop_addr = dop_base | {{(ROW_W - RDR_CHIRP_W) {1'b0}}, dop_k};
  wire [ROW_W-1:0] d_size = {{(ROW_W - 1) {1'b0}}, 1'b1} << log2d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_active  <= 1'b0;
      dop_credits <= 2'd0;
      dop_r       <= {RDR_RANGE_W{1'b0}};
      dop_c       <= {RDR_CHAN_W{1'b0}};
      dop_col     <= {RDR_COL_W{1'b0}};
      dop_k       <= {RDR_CHIRP_W{1'b0}};
      dop_base    <= {ROW_W{1'b0}};
    end else if (seq_clear) begin
      dop_active  <= 1'b0;
      dop_credits <= 2'd0;
    end else if (seq_doppler_start) begin
      dop_active  <= 1'b1;
      dop_credits <= CREDITS_START;
      dop_r       <= {RDR_RANGE_W{1'b0}};
      dop_c       <= {RDR_CHAN_W{1'b0}};
      dop_col     <= {RDR_COL_W{1'b0}};
      dop_k       <= {RDR_CHIRP_W{1'b0}};
      dop_base    <= {ROW_W{1'b0}};
    end else begin
      dop_credits <= dop_credits + {1'b0, pow_row_free && dop_active} - {1'b0, dop_take_credit};
      if (dop_read) begin
        dop_k <= dop_col_end ? {RDR_CHIRP_W{1'b0}} : dop_k + 1'b1;
        if (dop_end) dop_active <= 1'b0;
        if (dop_col_end) begin
          dop_col <= dop_col + 1'b1;
          dop_c   <= dop_chan_end ? {RDR_CHAN_W{1'b0}} : dop_c + 1'b1;
          if (dop_chan_end) dop_r <= dop_r + 1'b1;
          if (dop_col[RDR_BANK_W-1:0] == {RDR_BANK_W{1'b1}}) dop_base <= dop_base + d_size;
        end
      end
    end
  end

  // Allow reads up to eight columns past the last one written back
  wire [COUNT_W-1:0] wr_cols = wr_count >> log2d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_col_limit <= COL_LAG;
    end else if (seq_clear || seq_doppler_start) begin
      dop_col_limit <= COL_LAG;
    end else begin
      dop_col_limit <= wr_cols + COL_LAG;
    end
  end

  // Angle reads: the C columns of a cell sit in C consecutive banks
  wire [RDR_COL_W-1:0] ang_col = column(ang_cube_rd_r, {RDR_CHAN_W{1'b0}}, chans);
  wire [GROUP_W-1:0] ang_group = ang_col[RDR_COL_W-1:RDR_BANK_W];
  wire [GROUP_W-1:0] ang_group_next = ang_group + 1'b1;
  wire [RDR_BANK_W-1:0] ang_first = ang_col[RDR_BANK_W-1:0];
  wire [ROW_W-1:0] ang_row = bank_row(ang_group, ang_cube_rd_d, log2d);
  wire [ROW_W-1:0] ang_row_next = bank_row(ang_group_next, ang_cube_rd_d, log2d);

  // Select the access of each bank
  reg [RDR_BANKS-1:0] bank_men;
  reg [RDR_BANKS-1:0] bank_wen;
  reg [RDR_BANKS*ROW_W-1:0] bank_addr;
  reg [RDR_BANK_W-1:0] offset;

  always @(*) begin
    for (bank_index = 0; bank_index < RDR_BANKS; bank_index = bank_index + 1) begin
      offset = bank_index[RDR_BANK_W-1:0] - ang_first;
      bank_wen[bank_index] = wr_valid_s2 && (wr_bank_s2 == bank_index[RDR_BANK_W-1:0]);
      bank_men[bank_index] = bank_wen[bank_index];
      bank_addr[bank_index*ROW_W+:ROW_W] = wr_row_s2;
      if (dop_read && (dop_col[RDR_BANK_W-1:0] == bank_index[RDR_BANK_W-1:0])) begin
        bank_men[bank_index] = 1'b1;
        bank_addr[bank_index*ROW_W+:ROW_W] = dop_addr;
      end
      if (ang_cube_rd_valid && (offset < chans)) begin
        bank_men[bank_index] = 1'b1;
        bank_addr[bank_index*ROW_W+:ROW_W] = (bank_index[RDR_BANK_W-1:0] < ang_first) ?
            ang_row_next : ang_row;
      end
    end
  end

  // Banks, with the inputs of an idle bank held
  wire [RDR_BANKS*RDR_SAMPLE_W-1:0] bank_dout;
  reg [RDR_BANKS*RDR_SAMPLE_W-1:0] bank_dout_s2;
  reg [RDR_BANKS-1:0] bank_rd_s1;

  generate
    for (bank = 0; bank < RDR_BANKS; bank = bank + 1) begin : g_bank
      reg  [       ROW_W-1:0] addr_hold;
      reg  [RDR_SAMPLE_W-1:0] din_hold;
      wire [       ROW_W-1:0] addr = bank_men[bank] ? bank_addr[bank*ROW_W+:ROW_W] : addr_hold;
      wire [RDR_SAMPLE_W-1:0] din = bank_wen[bank] ? wr_data_s2 : din_hold;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          addr_hold <= {ROW_W{1'b0}};
          din_hold  <= {RDR_SAMPLE_W{1'b0}};
        end else begin
          addr_hold <= addr;
          din_hold  <= din;
        end
      end

      wf_sram_sp #(
          .DEPTH (RDR_BANK_DEPTH),
          .ADDR_W(RDR_BANK_ADDR_W),
          .WIDTH (RDR_SAMPLE_W)
      ) u_bank (
          .clk (clk),
          .men (bank_men[bank]),
          .wen (bank_wen[bank]),
          .ren (bank_men[bank] && !bank_wen[bank]),
          .addr(addr),
          .din (din),
          .dout(bank_dout[bank*RDR_SAMPLE_W+:RDR_SAMPLE_W])
      );

      // Register read data before any logic, because it arrives late in the cycle
      always @(posedge clk) begin
        if (bank_rd_s1[bank]) begin
          bank_dout_s2[bank*RDR_SAMPLE_W+:RDR_SAMPLE_W] <= bank_dout[bank*RDR_SAMPLE_W+:RDR_SAMPLE_W];
        end
      end
    end
  endgenerate

  // Carry the read requests along the two-cycle latency
  reg dop_rd_s1;
  reg [RDR_BANK_W-1:0] dop_bank_s1;
  reg [RDR_BANK_W-1:0] dop_bank_s2;
  reg [RDR_CHIRP_W-1:0] dop_k_s1;
  reg [RDR_TAG_W-1:0] dop_tag_s1;
  reg ang_rd_s1;
  reg [RDR_BANK_W-1:0] ang_first_s1;
  reg [RDR_BANK_W-1:0] ang_first_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rd_s1     <= {RDR_BANKS{1'b0}};
      dop_rd_s1      <= 1'b0;
      dop_bank_s1    <= {RDR_BANK_W{1'b0}};
      dop_bank_s2    <= {RDR_BANK_W{1'b0}};
      dop_k_s1       <= {RDR_CHIRP_W{1'b0}};
      dop_tag_s1     <= {RDR_TAG_W{1'b0}};
      ang_rd_s1      <= 1'b0;
      ang_first_s1   <= {RDR_BANK_W{1'b0}};
      ang_first_s2   <= {RDR_BANK_W{1'b0}};
      cube_dop_valid <= 1'b0;
      cube_dop_k     <= {RDR_CHIRP_W{1'b0}};
      cube_dop_tag   <= {RDR_TAG_W{1'b0}};
      cube_ang_valid <= 1'b0;
    end else if (seq_clear) begin
      bank_rd_s1     <= {RDR_BANKS{1'b0}};
      dop_rd_s1      <= 1'b0;
      ang_rd_s1      <= 1'b0;
      cube_dop_valid <= 1'b0;
      cube_ang_valid <= 1'b0;
    end else begin
      bank_rd_s1     <= bank_men & ~bank_wen;
      dop_rd_s1      <= dop_read;
      dop_bank_s1    <= dop_col[RDR_BANK_W-1:0];
      dop_bank_s2    <= dop_bank_s1;
      dop_k_s1       <= dop_k;
      dop_tag_s1     <= {dop_r, 6'd0, dop_c};
      ang_rd_s1      <= ang_cube_rd_valid;
      ang_first_s1   <= ang_first;
      ang_first_s2   <= ang_first_s1;
      cube_dop_valid <= dop_rd_s1;
      cube_dop_k     <= dop_k_s1;
      cube_dop_tag   <= dop_tag_s1;
      cube_ang_valid <= ang_rd_s1;
    end
  end

  // Pick the Doppler sample and rotate the angle samples into channel order
  reg [RDR_CMAX*RDR_SAMPLE_W-1:0] ang_data;
  reg [RDR_BANK_W-1:0] ang_bank;

  assign cube_dop_data = bank_dout_s2[dop_bank_s2*RDR_SAMPLE_W+:RDR_SAMPLE_W];
  assign cube_ang_data = ang_data;

  always @(*) begin
    for (chan_index = 0; chan_index < RDR_CMAX; chan_index = chan_index + 1) begin
      ang_bank = ang_first_s2 + chan_index[RDR_BANK_W-1:0];
      ang_data[chan_index*RDR_SAMPLE_W+:RDR_SAMPLE_W] =
          (chan_index[RDR_SHAPE_C_W-1:0] < chans) ?
          bank_dout_s2[ang_bank*RDR_SAMPLE_W+:RDR_SAMPLE_W] : {RDR_SAMPLE_W{1'b0}};
    end
  end

  assign cube_busy = range_active || doppler_active || dop_active || wr_valid_s1 || wr_valid_s2 ||
      dop_rd_s1 || ang_rd_s1 || cube_dop_valid || cube_ang_valid || cube_range_done ||
      cube_doppler_done || ang_cube_rd_valid;

endmodule
