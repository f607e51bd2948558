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
localparam [11:0] BEQ_REG_ADAPT_CTRL  = 12'h024;
localparam [11:0] BEQ_REG_ADAPT_GEAR  = 12'h028;
localparam [11:0] BEQ_REG_ADAPT_MASK  = 12'h02C;
localparam [11:0] BEQ_REG_ADAPT_STATUS = 12'h030;
localparam [11:0] BEQ_REG_LIMIT_FLAGS = 12'h034;
localparam [11:0] BEQ_REG_SETTLE_CTRL = 12'h038;
localparam [11:0] BEQ_REG_MON_CTRL    = 12'h03C;
localparam [11:0] BEQ_REG_TAP0        = 12'h040;      // one word per tap, 0x040 to 0x068
localparam [11:0] BEQ_REG_LEVEL       = 12'h070;
localparam [11:0] BEQ_REG_H1          = 12'h074;
localparam [11:0] BEQ_REG_IRQ_STATUS  = 12'h078;
localparam [11:0] BEQ_REG_IRQ_ENABLE  = 12'h07C;
localparam [11:0] BEQ_REG_MSE         = 12'h080;
localparam [11:0] BEQ_REG_DISAGREE    = 12'h084;
localparam [11:0] BEQ_REG_MSE_THR     = 12'h088;
localparam [11:0] BEQ_REG_MON_STATUS  = 12'h08C;
localparam [11:0] BEQ_REG_LIMIT0      = 12'h0C0;      // one word per coefficient index, 0x0C0 to 0x0F0

localparam [31:0] BEQ_ID_VALUE        = 32'h42455110;  // "BEQ", version 1.0

// CTRL
localparam integer BEQ_CTRL_THR_EN    = 0;

// STATUS
localparam integer BEQ_STATUS_MODE    = 0;
localparam integer BEQ_STATUS_SWITCH  = 1;

// COMMIT
localparam integer BEQ_COMMIT_GO      = 0;
localparam integer BEQ_COMMIT_RESET   = 1;

// ADAPT_CTRL
localparam integer BEQ_ADAPT_EN       = 0;
localparam integer BEQ_ADAPT_U_LSB    = 4;            // [6:4] U_LOG2

// ADAPT_GEAR
localparam integer BEQ_GEAR_FAST_LSB  = 0;            // [3:0] MU_FAST
localparam integer BEQ_GEAR_SLOW_LSB  = 4;            // [7:4] MU_SLOW
localparam integer BEQ_GEAR_SETS_LSB  = 16;           // [31:16] FAST_SETS
localparam [31:0] BEQ_GEAR_RESET      = {16'd6144, 8'd0, 4'd10, 4'd6};

// ADAPT_STATUS
localparam integer BEQ_ADAPT_STATUS_ADAPTING = 0;
localparam integer BEQ_ADAPT_STATUS_SLOW     = 1;
localparam integer BEQ_ADAPT_STATUS_SETTLED  = 2;

// SETTLE_CTRL
localparam [15:0] BEQ_SETTLE_RESET    = 16'd64;

// MON_CTRL
localparam integer BEQ_MON_EN         = 0;
localparam integer BEQ_MON_WIN_LSB    = 8;            // [11:8] WIN_LOG2
localparam integer BEQ_MON_PERIOD_LSB = 12;           // [15:12] PERIOD_LOG2
localparam [3:0] BEQ_MON_WIN_RESET    = 4'd10;
localparam [3:0] BEQ_MON_PERIOD_RESET = 4'd10;

// IRQ_STATUS AND IRQ_ENABLE
localparam integer BEQ_IRQ_SETTLED    = 0;
localparam integer BEQ_IRQ_LIMIT      = 1;
localparam integer BEQ_IRQ_MSE        = 2;
localparam integer BEQ_IRQS           = 3;

// MSE_THR
localparam [31:0] BEQ_MSE_THR_RESET   = 32'hFFFFFFFF;

// LIMITS: lower at bit 0, upper at bit 16, each in its coefficient's own format
localparam integer BEQ_LIMIT_LOWER_LSB = 0;
localparam integer BEQ_LIMIT_UPPER_LSB = 16;
localparam [31:0] BEQ_LIMIT_TAP_RESET   = 32'h01FF_0200;
localparam [31:0] BEQ_LIMIT_LEVEL_RESET = 32'h03FF_0000;
localparam [31:0] BEQ_LIMIT_H1_RESET    = 32'h007F_0080;
