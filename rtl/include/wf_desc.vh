// Layer descriptor fields and completion codes

// Descriptor words, byte offsets
localparam integer DESC_BYTES = 64;
localparam integer DESC_CFG_BEATS = 4;
localparam integer DESC_STAT_OFFSET = 32;
localparam integer DESC_STAT_BEATS = 4;

// LCFG word (offset 0x00)
localparam integer LCFG_OP_LSB = 0;
localparam integer LCFG_OP_W = 2;
localparam integer LCFG_ACT16_BIT = 4;
localparam integer LCFG_WGT16_BIT = 5;
localparam integer LCFG_OUT16_BIT = 6;
localparam integer LCFG_RELU_BIT = 7;
localparam integer LCFG_POOL_BIT = 8;
localparam integer LCFG_STRIDE2_BIT = 9;
localparam integer LCFG_CAS_IN_BIT = 10;
localparam integer LCFG_CAS_OUT_BIT = 11;
localparam integer LCFG_KH_LSB = 12;
localparam integer LCFG_KW_LSB = 16;
localparam integer LCFG_K_W = 3;
localparam integer LCFG_PAD_T_LSB = 20;
localparam integer LCFG_PAD_B_LSB = 22;
localparam integer LCFG_PAD_L_LSB = 24;
localparam integer LCFG_PAD_R_LSB = 26;
localparam integer LCFG_PAD_W = 2;

// Layer types
localparam [1:0] OP_CONV = 2'd0;
localparam [1:0] OP_DWCONV = 2'd1;
localparam [1:0] OP_FC = 2'd2;

// LSHAPE word (offset 0x04)
localparam integer LSHAPE_IN_W_LSB = 0;
localparam integer LSHAPE_IN_H_LSB = 16;
localparam integer LSHAPE_DIM_W = 10;

// LCHAN word (offset 0x08)
localparam integer LCHAN_IN_C_LSB = 0;
localparam integer LCHAN_OUT_C_LSB = 16;
localparam integer LCHAN_C_W = 14;

// LTILE word (offset 0x0C)
localparam integer LTILE_ROWS_LSB = 0;
localparam integer LTILE_ROWS_W = 8;
localparam integer LTILE_GROUPS_LSB = 8;
localparam integer LTILE_GROUPS_W = 8;
localparam integer LTILE_IN_A_LSB = 16;
localparam integer LTILE_IN_B_LSB = 18;
localparam integer LTILE_IN_DBL_BIT = 20;
localparam integer LTILE_OUT_A_LSB = 24;
localparam integer LTILE_OUT_B_LSB = 26;
localparam integer LTILE_OUT_DBL_BIT = 28;
localparam integer LTILE_SLOT_W = 2;

// LPITCH word (offset 0x1C), in 8-byte words
localparam integer LPITCH_IN_ROW_LSB = 0;
localparam integer LPITCH_OUT_ROW_LSB = 12;
localparam integer LPITCH_ROW_W = 12;
localparam integer LPITCH_OUT_PIX_LSB = 24;
localparam integer LPITCH_PIX_W = 8;

// Completion and error codes
localparam [7:0] CODE_OK = 8'h00;
localparam [7:0] CODE_AXI_RD = 8'h01;
localparam [7:0] CODE_AXI_WR = 8'h02;
localparam [7:0] CODE_BAD_OP = 8'h10;
localparam [7:0] CODE_BAD_KERNEL = 8'h11;
localparam [7:0] CODE_BAD_SHAPE = 8'h12;
localparam [7:0] CODE_BAD_TILE = 8'h13;
localparam [7:0] CODE_SLOT_CLASH = 8'h14;
localparam [7:0] CODE_OVERLAP = 8'h15;
localparam [7:0] CODE_CASCADE = 8'h16;
localparam [7:0] CODE_ALIGN = 8'h17;
localparam [7:0] CODE_WGT_FIT = 8'h18;
localparam [7:0] CODE_ABORTED = 8'h20;
