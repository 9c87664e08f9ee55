// Post-processor output address

module wf_post_addr (
    clk,
    addr_out16,
    addr_pool,
    addr_out_s2,
    addr_slot,
    addr_y,
    addr_row0,
    addr_x0,
    addr_f0,
    addr_ng,
    addr_rw,
    addr_col,
    addr_row,
    addr_bank,
    addr_word0,
    addr_word1
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = SPAD_ACT_AW;
  localparam integer BANK_W = 3;
  localparam integer COL_W = 3;
  localparam integer LOCAL_W = 8;
  localparam integer PROD_W = 2 * LOCAL_W;
  localparam integer SLOT_SHIFT_HIGH = 7;
  localparam integer SLOT_SHIFT_LOW = 6;

  input wire clk;
  input wire addr_out16;
  input wire addr_pool;
  input wire addr_out_s2;
  input wire [PASS_OUT_SLOT_W-1:0] addr_slot;
  input wire [PASS_Y_W-1:0] addr_y;
  input wire [PASS_OUT_ROW0_W-1:0] addr_row0;
  input wire [PASS_X0_W-1:0] addr_x0;
  input wire [PASS_F0_W-1:0] addr_f0;
  input wire [PASS_OUT_NG_W-1:0] addr_ng;
  input wire [PASS_OUT_RW_W-1:0] addr_rw;
  input wire [COL_W-1:0] addr_col;
  input wire addr_row;
  output wire [BANK_W-1:0] addr_bank;
  output wire [AW-1:0] addr_word0;
  output wire [AW-1:0] addr_word1;

  // Place the pixel in the slot
  // Bits above the slot size are zero for every layout that fits a slot, so
  // the row, plane and product terms are cut to the address width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PASS_Y_W-1:0] map_row = addr_pool ? (addr_y >> 1) : (addr_y + {{(PASS_Y_W - 1) {1'b0}}, addr_row});
  wire [PASS_Y_W-1:0] local_row = map_row - addr_row0;
  wire [PASS_X0_W-1:0] map_col = addr_x0 + {{(PASS_X0_W - COL_W) {1'b0}}, addr_col};
  wire [PASS_F0_W-1:0] plane = addr_out16 ? (addr_f0 >> 2) : (addr_f0 >> 3);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LOCAL_W-1:0] addr_row_s1;
  reg [PASS_X0_W-1:0] addr_col_s1;
  reg [LOCAL_W-1:0] addr_plane_s1;
  reg [PASS_OUT_SLOT_W-1:0] addr_slot_s1;
  reg addr_s2_s1;
  reg [PASS_OUT_NG_W-1:0] addr_ng_s1;
  reg [PASS_OUT_RW_W-1:0] addr_rw_s1;

  always @(posedge clk) begin
    addr_row_s1   <= local_row[LOCAL_W-1:0];
    addr_col_s1   <= addr_pool ? (map_col >> 1) : map_col;
    addr_plane_s1 <= plane[LOCAL_W-1:0];
    addr_slot_s1  <= addr_slot;
    addr_s2_s1    <= addr_out_s2;
    addr_ng_s1    <= addr_ng;
    addr_rw_s1    <= addr_rw;
  end

  // Form the address terms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] row_offset = addr_row_s1 * addr_rw_s1;
  wire [PROD_W-1:0] plane_offset = addr_plane_s1 * addr_ng_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AW-1:0] slot_wide = {{(AW - PASS_OUT_SLOT_W) {1'b0}}, addr_slot_s1};
  wire [PASS_X0_W-1:0] cell_index_narrow = addr_col_s1 >> 3;
  wire [PASS_X0_W-1:0] cell_index_wide = {3'b000, addr_col_s1[PASS_X0_W-1:4], addr_col_s1[0]};
  wire [PASS_X0_W-1:0] cell_index = addr_s2_s1 ? cell_index_wide : cell_index_narrow;
  wire [BANK_W-1:0] bank_col = addr_s2_s1 ? addr_col_s1[BANK_W:1] : addr_col_s1[BANK_W-1:0];

  reg [AW-1:0] addr_slot_base_s2;
  reg [AW-1:0] addr_row_offset_s2;
  reg [AW-1:0] addr_plane_offset_s2;
  reg [AW-1:0] addr_cell_s2;
  reg [AW-1:0] addr_ng_s2;
  reg [BANK_W-1:0] addr_bank_s2;

  always @(posedge clk) begin
    addr_slot_base_s2    <= (slot_wide << SLOT_SHIFT_HIGH) + (slot_wide << SLOT_SHIFT_LOW);
    addr_row_offset_s2   <= row_offset[AW-1:0];
    addr_plane_offset_s2 <= plane_offset[AW-1:0];
    addr_cell_s2         <= cell_index[AW-1:0];
    addr_ng_s2           <= {{(AW - PASS_OUT_NG_W) {1'b0}}, addr_ng_s1};
    addr_bank_s2         <= bank_col + addr_plane_s1[BANK_W-1:0];
  end

  // Sum in two levels
  reg [AW-1:0] addr_base_s3;
  reg [AW-1:0] addr_part_s3;
  reg [AW-1:0] addr_ng_s3;
  reg [BANK_W-1:0] addr_bank_s3;

  always @(posedge clk) begin
    addr_base_s3 <= addr_slot_base_s2 + addr_row_offset_s2;
    addr_part_s3 <= addr_plane_offset_s2 + addr_cell_s2;
    addr_ng_s3   <= addr_ng_s2;
    addr_bank_s3 <= addr_bank_s2;
  end

  reg [AW-1:0] addr_word0_s4;
  reg [AW-1:0] addr_word1_s4;
  reg [BANK_W-1:0] addr_bank_s4;

  always @(posedge clk) begin
    addr_word0_s4 <= addr_base_s3 + addr_part_s3;
    addr_word1_s4 <= addr_base_s3 + addr_part_s3 + addr_ng_s3;
    addr_bank_s4  <= addr_bank_s3;
  end

  assign addr_bank  = addr_bank_s4;
  assign addr_word0 = addr_word0_s4;
  assign addr_word1 = addr_word1_s4;

endmodule
