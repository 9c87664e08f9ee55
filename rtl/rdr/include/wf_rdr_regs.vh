// Radar chain register map

// Offsets
localparam [11:0] RDR_REG_ID = 12'h000;
localparam [11:0] RDR_REG_VERSION = 12'h004;
localparam [11:0] RDR_REG_CTRL = 12'h008;
localparam [11:0] RDR_REG_STATUS = 12'h00C;
localparam [11:0] RDR_REG_IRQ_STATUS = 12'h010;
localparam [11:0] RDR_REG_IRQ_ENABLE = 12'h014;
localparam [11:0] RDR_REG_FRAME_ADDR = 12'h018;
localparam [11:0] RDR_REG_FRAME_PUSH = 12'h01C;
localparam [11:0] RDR_REG_ERR_INFO = 12'h020;
localparam [11:0] RDR_REG_FRAMES_DONE = 12'h024;
localparam [11:0] RDR_REG_CREDITS = 12'h028;
localparam [11:0] RDR_REG_CONST_SIZE = 12'h030;
localparam [11:0] RDR_REG_CONST_MEM = 12'h034;

// Constant values
localparam [31:0] RDR_ID_VALUE = 32'h5746_5244;
localparam [31:0] RDR_VERSION_VALUE = 32'h0001_0000;
localparam [31:0] RDR_CONST_SIZE_VALUE = 32'h0100_6468;
localparam [31:0] RDR_CONST_MEM_VALUE = 32'h1000_2000;

// CTRL fields
localparam integer RDR_CTRL_ENABLE_BIT = 0;
localparam integer RDR_CTRL_ABORT_BIT = 1;
localparam integer RDR_CTRL_CREDIT_CLR_BIT = 2;
localparam integer RDR_CTRL_PWR_EN_BIT = 8;

// STATUS fields
localparam integer RDR_STATUS_BUSY_BIT = 0;
localparam integer RDR_STATUS_DRAIN_BIT = 1;
localparam integer RDR_STATUS_BLOCK_BIT = 2;
localparam integer RDR_STATUS_QLEVEL_LSB = 4;
localparam integer RDR_STATUS_PASS_LSB = 8;
localparam integer RDR_STATUS_AXI_IDLE_BIT = 12;

// IRQ_STATUS and IRQ_ENABLE bits
localparam integer RDR_IRQ_FRAME_BIT = 0;
localparam integer RDR_IRQ_ERROR_BIT = 1;
localparam integer RDR_IRQ_ABORT_BIT = 2;
localparam integer RDR_IRQ_PUSH_BIT = 3;
localparam integer RDR_IRQ_W = 4;

// ERR_INFO fields
localparam integer RDR_ERR_CODE_LSB = 0;
localparam integer RDR_ERR_FIELD_LSB = 8;
localparam integer RDR_ERR_PASS_LSB = 16;
localparam integer RDR_ERR_FRAME_LSB = 24;

// CREDITS fields
localparam integer RDR_CREDITS_COUNT_LSB = 0;
localparam integer RDR_CREDITS_DEBT_LSB = 16;
