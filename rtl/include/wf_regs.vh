// Wilberforce-NPU register map

// Offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_VERSION = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_STATUS = 12'h00C;
localparam [11:0] REG_IRQ_STATUS = 12'h010;
localparam [11:0] REG_IRQ_ENABLE = 12'h014;
localparam [11:0] REG_JOB_ADDR = 12'h018;
localparam [11:0] REG_JOB_PUSH = 12'h01C;
localparam [11:0] REG_ERR_INFO = 12'h020;
localparam [11:0] REG_JOBS_DONE = 12'h024;
localparam [11:0] REG_CONST_TERMS = 12'h030;
localparam [11:0] REG_CONST_SIZE = 12'h034;
localparam [11:0] REG_CONST_ARRAY = 12'h038;

// Constant values
localparam [31:0] REG_ID_VALUE = 32'h5746_4E50;
localparam [31:0] REG_VERSION_VALUE = 32'h0001_0000;

// CTRL fields
localparam integer CTRL_ENABLE_BIT = 0;
localparam integer CTRL_ABORT_BIT = 1;
localparam integer CTRL_PWR_EN_BIT = 8;

// STATUS fields
localparam integer STATUS_BUSY_BIT = 0;
localparam integer STATUS_DRAINING_BIT = 1;
localparam integer STATUS_PUSH_BLOCKED_BIT = 2;
localparam integer STATUS_QLEVEL_LSB = 4;
localparam integer STATUS_QLEVEL_W = 3;

// IRQ_STATUS and IRQ_ENABLE fields
localparam integer IRQ_JOB_DONE_BIT = 0;
localparam integer IRQ_ERROR_BIT = 1;
localparam integer IRQ_ABORT_DONE_BIT = 2;
localparam integer IRQ_PUSH_ERR_BIT = 3;
localparam integer IRQ_W = 4;

// JOB_PUSH fields
localparam integer JOB_COUNT_LSB = 0;
localparam integer JOB_COUNT_W = 8;

// ERR_INFO fields
localparam integer ERR_CODE_LSB = 0;
localparam integer ERR_CODE_W = 8;
localparam integer ERR_LAYER_LSB = 8;
localparam integer ERR_LAYER_W = 8;
localparam integer ERR_JOB_LSB = 24;
localparam integer ERR_JOB_W = 8;
