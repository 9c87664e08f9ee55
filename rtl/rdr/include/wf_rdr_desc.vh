// Radar frame descriptor fields and error codes

// Descriptor size
localparam integer RDR_DESC_BYTES = 80;
localparam integer RDR_DESC_WORDS = 20;
localparam integer RDR_DESC_BEATS = 10;
localparam integer RDR_DESC_W = 640;

// Word indices (byte offset / 4)
localparam integer RDR_W_ADC_ADDR = 0;
localparam integer RDR_W_CHIRP_PITCH = 1;
localparam integer RDR_W_CHAN_PITCH = 2;
localparam integer RDR_W_SHAPE = 3;
localparam integer RDR_W_RWIN_ADDR = 4;
localparam integer RDR_W_DWIN_ADDR = 5;
localparam integer RDR_W_SCALE = 6;
localparam integer RDR_W_MAP_ADDR = 7;
localparam integer RDR_W_MAP_CFG = 8;
localparam integer RDR_W_MAP_LEVEL = 9;
localparam integer RDR_W_CFAR = 10;
localparam integer RDR_W_DET_ADDR = 11;
localparam integer RDR_W_DET_MAX = 12;
localparam integer RDR_W_STAT_ADDR = 13;
localparam integer RDR_W_CAL0 = 14;

// SHAPE word
localparam integer RDR_SHAPE_LOG2N_LSB = 0;
localparam integer RDR_SHAPE_LOG2D_LSB = 4;
localparam integer RDR_SHAPE_C_LSB = 8;
localparam integer RDR_SHAPE_C_W = 3;
localparam integer RDR_SHAPE_LOG2RB_LSB = 12;
localparam integer RDR_SHAPE_CPLX_BIT = 16;
localparam integer RDR_SHAPE_TICK_BIT = 17;
localparam integer RDR_SHAPE_LOG2NA_LSB = 20;
localparam integer RDR_SHAPE_LOG2NA_W = 3;

// SCALE word
localparam integer RDR_SCALE_RMASK_LSB = 0;
localparam integer RDR_SCALE_DMASK_LSB = 8;
localparam integer RDR_SCALE_AMASK_LSB = 16;
localparam integer RDR_SCALE_MASK_W = 8;

// MAP_CFG word
localparam integer RDR_MAP_PITCH_LSB = 0;
localparam integer RDR_MAP_PITCH_W = 16;
localparam integer RDR_MAP_MAP16_BIT = 16;
localparam integer RDR_MAP_PERCHAN_BIT = 17;
localparam integer RDR_MAP_CENTRE_BIT = 18;
localparam integer RDR_MAP_SHIFT_LSB = 20;
localparam integer RDR_MAP_SHIFT_W = 4;

// MAP_LEVEL word
localparam integer RDR_LEVEL_OFFSET_LSB = 0;
localparam integer RDR_LEVEL_THRESH_LSB = 16;
localparam integer RDR_LEVEL_W = 16;

// CFAR word
localparam integer RDR_CFAR_DIR_LSB = 0;
localparam integer RDR_CFAR_MODE_LSB = 2;
localparam integer RDR_CFAR_G_LSB = 4;
localparam integer RDR_CFAR_G_W = 3;
localparam integer RDR_CFAR_TCODE_LSB = 8;
localparam integer RDR_CFAR_PEAK_BIT = 12;

// CFAR directions and modes
localparam [1:0] RDR_DIR_RANGE = 2'd1;
localparam [1:0] RDR_DIR_DOPPLER = 2'd2;
localparam [1:0] RDR_DIR_BOTH = 2'd3;
localparam [1:0] RDR_MODE_CA = 2'd0;
localparam [1:0] RDR_MODE_GO = 2'd1;
localparam [1:0] RDR_MODE_SO = 2'd2;

// DET_MAX word
localparam integer RDR_DET_MAX_W = 9;

// Field extraction from the packed descriptor, word w, bit b
`define RDR_DESC_BIT(desc, w, b) desc[32*(w)+(b)]
`define RDR_DESC_FIELD(desc, w, b, n) desc[32*(w)+(b)+:(n)]

// Status record
localparam integer RDR_STAT_BEATS = 4;

// Error codes
localparam [7:0] RDR_ERR_NONE = 8'h00;
localparam [7:0] RDR_ERR_RD = 8'h01;
localparam [7:0] RDR_ERR_WR = 8'h02;
localparam [7:0] RDR_ERR_ABORT = 8'h03;
localparam [7:0] RDR_ERR_CREDIT_OVF = 8'h04;
localparam [7:0] RDR_ERR_BAD_N = 8'h10;
localparam [7:0] RDR_ERR_BAD_D = 8'h11;
localparam [7:0] RDR_ERR_BAD_C = 8'h12;
localparam [7:0] RDR_ERR_BAD_RB = 8'h13;
localparam [7:0] RDR_ERR_CUBE = 8'h14;
localparam [7:0] RDR_ERR_MAP = 8'h15;
localparam [7:0] RDR_ERR_BAD_NA = 8'h16;
localparam [7:0] RDR_ERR_ALIGN = 8'h17;
localparam [7:0] RDR_ERR_MAP_PITCH = 8'h18;
localparam [7:0] RDR_ERR_CFAR_CFG = 8'h19;
localparam [7:0] RDR_ERR_CFAR_LINE = 8'h1A;
localparam [7:0] RDR_ERR_DET_MAX = 8'h1B;
localparam [7:0] RDR_FIELD_NONE = 8'hFF;
