// APB register offsets (byte addresses) and fields

localparam integer APB_ADDR_W     = 12;
localparam integer APB_DATA_W     = 32;

localparam [11:0] REG_ID          = 12'h000;
localparam [11:0] REG_BUILD       = 12'h004;
localparam [11:0] REG_CTRL        = 12'h008;
localparam [11:0] REG_STATUS      = 12'h00C;
localparam [11:0] REG_IRQ_STATUS  = 12'h010;
localparam [11:0] REG_IRQ_ENABLE  = 12'h014;
localparam [11:0] REG_RESTART_CFG = 12'h018;
localparam [11:0] REG_TRAIN_TIMER = 12'h020;
localparam [11:0] REG_LOCK_TIMER  = 12'h024;
localparam [11:0] REG_REQ_TIMER   = 12'h028;
localparam [11:0] REG_HOLD_CFG    = 12'h02C;
localparam [11:0] REG_DONE_TIMER  = 12'h030;
localparam [11:0] REG_FAULT_TIMER = 12'h034;
localparam [11:0] REG_LOCK_CFG    = 12'h038;
localparam [11:0] REG_FALLBACK_CFG = 12'h03C;
localparam [11:0] REG_TAP_LIMIT0  = 12'h040;          // one word per tap, 0x040 to 0x04C
localparam [11:0] REG_SUM_LIMIT   = 12'h050;
localparam [11:0] REG_RECOVERY_PRESET = 12'h054;
localparam [11:0] REG_PRESET0     = 12'h060;          // one word per preset, 0x060 to 0x06C
localparam [11:0] REG_LOCAL_COEF  = 12'h070;
localparam [11:0] REG_LOCAL_STS   = 12'h074;
localparam [11:0] REG_RX_FIELDS   = 12'h078;
localparam [11:0] REG_TX_FIELDS   = 12'h07C;
localparam [11:0] REG_SW_REQ      = 12'h080;
localparam [11:0] REG_SW_RESULT   = 12'h084;
localparam [11:0] REG_EYE_CFG     = 12'h090;
localparam [11:0] REG_EYE_MASK    = 12'h094;
localparam [11:0] REG_EYE_CMD     = 12'h098;
localparam [11:0] REG_EYE_HEIGHT  = 12'h09C;
localparam [11:0] REG_EYE_CLOSED  = 12'h0A0;
localparam [11:0] REG_EYE_EDGE0   = 12'h0A4;          // one word per eye, 0x0A4 to 0x0AC
localparam [11:0] REG_HCL_CFG     = 12'h0B0;
localparam [11:0] REG_HCL_RESULT  = 12'h0B4;
localparam [11:0] REG_HCL_OFFSET  = 12'h0B8;
localparam [11:0] REG_HCL_COUNT   = 12'h0BC;
localparam [11:0] REG_BG_CFG      = 12'h0C0;
localparam [11:0] REG_BG_HEIGHT   = 12'h0C4;
localparam [11:0] REG_CNT_HSHAKE  = 12'h0D0;
localparam [11:0] REG_CNT_WINDOW  = 12'h0D4;
localparam [11:0] REG_CNT_CRC     = 12'h0D8;
localparam [11:0] REG_CNT_LOSS    = 12'h0DC;
localparam [11:0] REG_CNT_TIMEOUT = 12'h0E0;
localparam [11:0] REG_CNT_RETRY   = 12'h0E4;
localparam [11:0] REG_CNT_RESTART = 12'h0E8;
localparam [11:0] REG_CNT_FALLBACK = 12'h0EC;

localparam [31:0] BLT_ID_VALUE    = 32'h424C_5410;    // "BLT", version 1.0

// FALLBACK_CFG and RECOVERY_PRESET reset values
localparam [15:0] FALLBACK_SLOTS_INIT  = 16'd1024;
localparam [27:0] RECOVERY_PRESET_INIT = {-7'sd4, 7'sd30, -7'sd12, 7'sd2};  // c(+1) .. c(-2)

// CTRL
localparam integer CTRL_START     = 0;                // write 1: leave idle or failed
localparam integer CTRL_RESTART   = 1;                // write 1: restart training
localparam integer CTRL_STOP      = 2;                // write 1: return to idle
localparam integer CTRL_AUTO      = 3;                // start on CDR lock
localparam integer CTRL_CLIMB_EN  = 4;
localparam integer CTRL_FAULT_EN  = 5;                // PCS link fault restarts mission
localparam integer CTRL_BG_EN     = 6;

// IRQ_STATUS and IRQ_ENABLE
localparam integer IRQ_W          = 8;
localparam integer IRQ_MISSION    = 0;
localparam integer IRQ_FAILED     = 1;
localparam integer IRQ_RESTART    = 2;
localparam integer IRQ_LOCK_LOSS  = 3;
localparam integer IRQ_SW_DONE    = 4;
localparam integer IRQ_EYE_DONE   = 5;
localparam integer IRQ_LOW_EYE    = 6;
localparam integer IRQ_CLIMB_DONE = 7;
