// Bataan-EQ APB register offsets (byte addresses) and fields

localparam integer BEQ_APB_ADDR_W   = 12;
localparam integer BEQ_APB_DATA_W   = 32;

localparam [11:0] BEQ_REG_ID          = 12'h000;
localparam [11:0] BEQ_REG_BUILD       = 12'h004;
localparam [11:0] BEQ_REG_CTRL        = 12'h008;
localparam [11:0] BEQ_REG_MODE        = 12'h00C;
localparam [11:0] BEQ_REG_STATUS      = 12'h010;
localparam [11:0] BEQ_REG_DROP_COUNT  = 12'h014;
localparam [11:0] BEQ_REG_COMMIT      = 12'h020;
localparam [11:0] BEQ_REG_TAP0        = 12'h040;      // one word per tap, 0x040 to 0x068
localparam [11:0] BEQ_REG_LEVEL       = 12'h070;
localparam [11:0] BEQ_REG_H1          = 12'h074;

localparam [31:0] BEQ_ID_VALUE        = 32'h42455101;  // "BEQ", version 0.1

// CTRL
localparam integer BEQ_CTRL_THR_EN    = 0;

// STATUS
localparam integer BEQ_STATUS_MODE    = 0;
localparam integer BEQ_STATUS_SWITCH  = 1;
