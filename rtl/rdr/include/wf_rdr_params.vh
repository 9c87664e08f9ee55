// Radar chain sizes and unit interfaces

// Transform and frame limits
localparam integer RDR_LOG2_NMAX = 8;
localparam integer RDR_LOG2_DMAX = 6;
localparam integer RDR_CMAX = 4;
localparam integer RDR_LOG2_NAMAX = 6;
localparam integer RDR_LOG2_MIN = 3;
localparam integer RDR_DETMAX = 256;
localparam integer RDR_CUBE_MAX = 8192;
localparam integer RDR_MAP_MAX = 4096;
localparam integer RDR_QUEUE_DEPTH = 2;

// Field widths
localparam integer RDR_LOG2_W = 4;
localparam integer RDR_CHAN_W = 2;
localparam integer RDR_CHIRP_W = 6;
localparam integer RDR_RANGE_W = 8;
localparam integer RDR_BIN_W = 8;
localparam integer RDR_DOPPLER_W = 6;
localparam integer RDR_DET_W = 9;
localparam integer RDR_COUNT_W = 16;
localparam integer RDR_TAG_W = 16;
localparam integer RDR_SAMPLE_W = 32;
localparam integer RDR_PART_W = 16;
localparam integer RDR_POWER_W = 32;
localparam integer RDR_SUM_W = 34;
localparam integer RDR_LOG_W = 16;
localparam integer RDR_SAT_W = 5;
localparam integer RDR_WIN_SAT_W = 2;
localparam integer RDR_PASS_W = 3;
localparam integer RDR_CODE_W = 8;
localparam integer RDR_FRAME_W = 32;

// AXI and APB
localparam integer RDR_AXI_ADDR_W = 32;
localparam integer RDR_AXI_DATA_W = 64;
localparam integer RDR_AXI_ID_W = 4;
localparam integer RDR_BEAT_BYTES = 8;
localparam integer RDR_BURST_MAX = 16;
localparam integer RDR_OUTSTANDING = 8;
localparam integer RDR_CMD_BEATS_W = 8;
localparam integer RDR_APB_ADDR_W = 12;
localparam integer RDR_APB_DATA_W = 32;

// Read destinations
localparam [1:0] RDR_DEST_DESC = 2'd0;
localparam [1:0] RDR_DEST_WIN = 2'd1;
localparam [1:0] RDR_DEST_ADC = 2'd2;

// Passes, as STATUS.PASS and ERR_INFO.PASS
localparam [2:0] RDR_PASS_NONE = 3'd0;
localparam [2:0] RDR_PASS_WIN = 3'd1;
localparam [2:0] RDR_PASS_RANGE = 3'd2;
localparam [2:0] RDR_PASS_DOPPLER = 3'd3;
localparam [2:0] RDR_PASS_CFAR = 3'd4;
localparam [2:0] RDR_PASS_STATUS = 3'd5;

// Cube: 8 banks of 1,024 x 32
localparam integer RDR_BANKS = 8;
localparam integer RDR_BANK_W = 3;
localparam integer RDR_BANK_DEPTH = 1024;
localparam integer RDR_BANK_ADDR_W = 10;
localparam integer RDR_COL_W = 10;
localparam integer RDR_CUBE_RD_LAT = 2;

// Map memory: 4,096 x 16, and flag memory: 256 x 16
localparam integer RDR_MAP_ADDR_W = 12;
localparam integer RDR_MAP_RD_LAT = 2;
localparam integer RDR_FLAG_DEPTH = 256;
localparam integer RDR_FLAG_ADDR_W = 8;
localparam integer RDR_FLAG_WORD_W = 16;

// FFT engine
localparam integer RDR_FFT_STAGES = 8;
localparam integer RDR_TWIDDLE_W = 16;
localparam integer RDR_TWIDDLE_ENTRIES = 256;
localparam integer RDR_FFT_EXTRA_LAT_MAX = 40;

// log2 fraction table
localparam integer RDR_LOG_FRAC_BITS = 6;
localparam integer RDR_LOG_SCALE_BITS = 8;
