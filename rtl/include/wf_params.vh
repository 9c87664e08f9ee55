// Wilberforce-NPU global sizes

// Array geometry. WF_PNR_SMALL selects a 2 by 2 array for unit layouts that
// would not route at full size.
`ifdef WF_PNR_SMALL
localparam integer NPU_ROWS = 2;
localparam integer NPU_COLS = 2;
`else
localparam integer NPU_ROWS = 8;
localparam integer NPU_COLS = 8;
`endif
localparam integer NPU_LANES = 16;
localparam integer NPU_OPD_W = 16;
localparam integer NPU_EXP_W = 4;
localparam integer NPU_PEXP_W = 5;
localparam integer NPU_ACC_W = 32;
localparam integer NPU_LEN_W = 7;
localparam integer NPU_PAIRS_W = 17;

// Worst-case term counts published in CONST_TERMS
localparam integer NPU_TERMS_INT8 = 4;
localparam integer NPU_TERMS_INT16 = 8;

// Histogram window in cycles; bin counts reach 16 x 8 = 128
localparam integer NPU_HIST_WINDOW = 8;
localparam integer NPU_HIST_CNT_W = 8;
localparam integer NPU_HIST_BINS = 31;

// Flattened bus widths
localparam integer NPU_COL_OPD_W = NPU_COLS * NPU_LANES * NPU_OPD_W;
localparam integer NPU_ROW_OPD_W = NPU_ROWS * NPU_LANES * NPU_OPD_W;
localparam integer NPU_COL_LANES = NPU_COLS * NPU_LANES;
localparam integer NPU_ROW_LANES = NPU_ROWS * NPU_LANES;
localparam integer NPU_DRAIN_W = NPU_ROWS * NPU_COLS * 2 * NPU_ACC_W;

// Scratchpad geometry
localparam integer SPAD_WORD_W = 64;
localparam integer SPAD_ACT_BANKS = 8;
localparam integer SPAD_ACT_DEPTH = 768;
localparam integer SPAD_ACT_AW = 10;
localparam integer SPAD_ACT_SLOTS = 4;
localparam integer SPAD_ACT_SLOT_WORDS = 192;
localparam integer SPAD_WGT_BANKS = 4;
localparam integer SPAD_WGT_DEPTH = 1024;
localparam integer SPAD_WGT_AW = 10;
localparam integer SPAD_WGT_SLOTS = 2;
localparam integer SPAD_WGT_SLOT_WORDS = 2048;
localparam integer SPAD_WGT_SLOT_SHIFT = 11;
localparam integer SPAD_TICKET_W = 3;
localparam integer SPAD_ROWS_W = 8;
localparam integer POST_ROWS_W = 2;
localparam integer SPAD_WQ_DEPTH = 4;

// AXI4 master
localparam integer AXI_ADDR_W = 32;
localparam integer AXI_DATA_W = 64;
localparam integer AXI_STRB_W = 8;
localparam integer AXI_ID_W = 4;
localparam integer AXI_MAX_BEATS = 16;
localparam integer AXI_RD_OUTSTANDING = 8;
localparam integer AXI_WR_OUTSTANDING = 8;
localparam [1:0] AXI_RESP_OKAY = 2'b00;
localparam [1:0] AXI_BURST_INCR = 2'b01;
localparam [2:0] AXI_SIZE_8B = 3'd3;

// APB4 slave
localparam integer APB_ADDR_W = 12;
localparam integer APB_DATA_W = 32;

// Command and layer tags
localparam integer NPU_TAG_W = 4;
localparam integer NPU_JOB_DEPTH = 4;
