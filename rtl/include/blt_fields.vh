// Request and status field encodings, taps, presets and coefficients

// TAP INDEX (field order and register order)
localparam integer TAPS           = 4;
localparam integer TAP_CM2        = 0;                // c(-2)
localparam integer TAP_CM1        = 1;                // c(-1)
localparam integer TAP_C0         = 2;                // c(0)
localparam integer TAP_CP1        = 3;                // c(+1)
localparam integer TAP_IDX_W      = 2;

// COEFFICIENTS
localparam integer COEF_W         = 7;                // signed driver code
localparam integer COEF_BUS_W     = TAPS * COEF_W;    // tap t at [t*COEF_W +: COEF_W]
localparam integer SUM_W          = 9;                // sum of magnitudes, unsigned

// REQUEST FIELD (16 bits)
localparam integer FIELD_W        = 16;
localparam integer REQ_PRESET_BIT = 8;
localparam integer REQ_PIDX_LSB   = 9;                // preset index at [10:9]
localparam [1:0]   REQ_HOLD       = 2'b00;
localparam [1:0]   REQ_INC        = 2'b01;
localparam [1:0]   REQ_DEC        = 2'b10;
localparam [1:0]   REQ_RSVD       = 2'b11;            // received as hold, never sent

// STATUS FIELD (16 bits)
localparam integer STS_READY_BIT  = 8;
localparam [1:0]   STS_NOT_UPD    = 2'b00;
localparam [1:0]   STS_UPDATED    = 2'b01;
localparam [1:0]   STS_MINIMUM    = 2'b10;
localparam [1:0]   STS_MAXIMUM    = 2'b11;

// PRESETS (reset values of the preset registers, c(-2), c(-1), c(0), c(+1))
localparam integer PRESETS        = 4;
localparam [COEF_BUS_W-1:0] PRESET0_INIT = {7'sd0,  7'sd40, 7'sd0,   7'sd0};
localparam [COEF_BUS_W-1:0] PRESET1_INIT = {7'sd0,  7'sd40, -7'sd6,  7'sd0};
localparam [COEF_BUS_W-1:0] PRESET2_INIT = {-7'sd2, 7'sd34, -7'sd10, 7'sd0};
localparam [COEF_BUS_W-1:0] PRESET3_INIT = {-7'sd4, 7'sd30, -7'sd12, 7'sd2};

// LIMITS (reset values of the limit registers)
localparam [COEF_W-1:0] CM2_MIN_INIT = -7'sd8;
localparam [COEF_W-1:0] CM2_MAX_INIT = 7'sd8;
localparam [COEF_W-1:0] CM1_MIN_INIT = -7'sd20;
localparam [COEF_W-1:0] CM1_MAX_INIT = 7'sd8;
localparam [COEF_W-1:0] C0_MIN_INIT  = 7'sd16;
localparam [COEF_W-1:0] C0_MAX_INIT  = 7'sd48;
localparam [COEF_W-1:0] CP1_MIN_INIT = -7'sd20;
localparam [COEF_W-1:0] CP1_MAX_INIT = 7'sd8;
localparam [SUM_W-1:0]  SUM_MAX_INIT = 9'd48;

// HANDSHAKE RESULT (request engine to its requester)
localparam integer RES_W          = 3;
localparam [2:0]   RES_NONE       = 3'd0;
localparam [2:0]   RES_UPDATED    = 3'd1;
localparam [2:0]   RES_MINIMUM    = 3'd2;
localparam [2:0]   RES_MAXIMUM    = 3'd3;
localparam [2:0]   RES_FAILED     = 3'd4;
localparam [2:0]   RES_REFUSED    = 3'd5;             // command not accepted (software path)

// BUNDLE MODE
localparam integer MODE_W         = 2;
localparam [1:0]   MODE_IDLE      = 2'd0;             // PCS symbols, framer stopped
localparam [1:0]   MODE_TRAIN     = 2'd1;             // training frames
localparam [1:0]   MODE_MISSION   = 2'd2;             // PCS symbols, framer gated

// BUNDLE (receive to transmit), {mode, load, coefficients, status, request}
localparam integer BDL_REQ_LSB    = 0;
localparam integer BDL_STS_LSB    = 16;
localparam integer BDL_COEF_LSB   = 32;
localparam integer BDL_LOAD_BIT   = 60;
localparam integer BDL_MODE_LSB   = 61;
localparam integer BUNDLE_W       = 63;
localparam integer LAUNCH_DELAY   = 3;                // cycles from frame end to launch
localparam integer DRV_LOAD_DELAY = 3;                // transmit cycles from capture to driver load
