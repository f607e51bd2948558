// Bataan-EQ datapath widths, formats and latencies

// SAMPLES AND DECISIONS
localparam integer BEQ_ADC_W      = 7;        // ADC sample, two's complement
localparam integer BEQ_DEC_W      = 2;        // level index 0 to 3, amplitude 2i-3
localparam integer BEQ_CODE_W     = 7;        // threshold code, two's complement
localparam integer BEQ_MAX_LANES  = 112;

// FFE
localparam integer BEQ_FFE_PRE    = 2;        // pre-cursor taps, fixed
localparam integer BEQ_MAX_POST   = 8;
localparam integer BEQ_MAX_TAPS   = BEQ_FFE_PRE + 1 + BEQ_MAX_POST;
localparam integer BEQ_COEF_W     = 10;       // tap, two's complement, 256 = 1.0
localparam integer BEQ_COEF_FRAC  = 8;
localparam integer BEQ_PROD_W     = BEQ_ADC_W + BEQ_COEF_W;
localparam integer BEQ_SUM_W      = BEQ_PROD_W + 4;
localparam integer BEQ_Y_SHIFT    = 7;        // sum LSBs dropped, y LSB is half an ADC LSB
localparam integer BEQ_Y_W        = 9;        // equalized sample, saturated
localparam [BEQ_COEF_W-1:0] BEQ_MAIN_RESET = 10'd256;

// TARGET
localparam integer BEQ_LEVEL_W    = 10;       // L, unsigned, in quarter y LSBs
localparam integer BEQ_LEVEL_FRAC = 2;        // L, P, z and e bits below the y LSB
localparam integer BEQ_H1_W       = 8;        // h1, two's complement, 128 = 1.0
localparam integer BEQ_H1_FRAC    = 7;
localparam integer BEQ_ISI_W      = 11;       // P = round(L*h1), quarter y LSBs, two's complement
localparam [BEQ_LEVEL_W-1:0] BEQ_LEVEL_RESET = 10'd128;
localparam [BEQ_H1_W-1:0]    BEQ_H1_RESET    = 8'd0;

// DFE
localparam integer BEQ_Z_W        = 14;       // slicer input and error, quarter y LSBs
localparam integer BEQ_THR_SHIFT  = 3;        // threshold code to slicer input scale

// MLSD
localparam integer BEQ_BLOCK      = 16;       // decided symbols per window
localparam integer BEQ_WARMUP     = 8;
localparam integer BEQ_DEPTH      = 8;
localparam integer BEQ_WINDOW     = BEQ_WARMUP + BEQ_BLOCK + BEQ_DEPTH;
localparam integer BEQ_STATES     = 4;
localparam integer BEQ_DIFF_MAX   = 252;      // |4y - L*a - P*b| saturates here, quarter y LSBs
localparam integer BEQ_BM_SHIFT   = 8;        // squared difference LSBs dropped
localparam integer BEQ_BM_W       = 8;
localparam integer BEQ_PM_W       = 13;       // 32 saturated branch metrics fit

// LATENCIES, IN CYCLES FROM THE EDGE THAT SAMPLES THE ADC WORD
localparam integer BEQ_LAT_FFE    = 5;        // y registered
localparam integer BEQ_LAT_DFE    = 9;        // DFE port
localparam integer BEQ_LAT_MLSD   = 41;       // MLSD decisions registered
localparam integer BEQ_LAT_DATA_DFE  = BEQ_LAT_DFE + 1;
localparam integer BEQ_LAT_DATA_MLSD = BEQ_LAT_MLSD + 1;
localparam integer BEQ_LAT_GAP    = BEQ_LAT_DATA_MLSD - BEQ_LAT_DATA_DFE;
localparam integer BEQ_SWITCH_FILL = 15;      // MLSD clock on before a switch to it

// COEFFICIENT INDEX: c = j + 2 for tap c(j), then L and h1
localparam integer BEQ_COEF_L     = BEQ_MAX_TAPS;
localparam integer BEQ_COEF_H1    = BEQ_MAX_TAPS + 1;
localparam integer BEQ_COEFS      = BEQ_MAX_TAPS + 2;

// SAMPLED LANES, ONE IN 16 OF EVERY WORD
localparam integer BEQ_SAMPLE_STRIDE = 16;
localparam integer BEQ_PHASE_W    = 4;        // phase = valid words since reset, mod 16

// ADAPTATION
localparam integer BEQ_ADAPT_FRAC = 20;       // integrator bits below the coefficient LSB
localparam integer BEQ_TAP_GRAD_SHIFT = 2;    // tap updates scaled down against L and h1
localparam integer BEQ_GRAD_W     = 10;       // update sum of the sampled lanes, two's complement
localparam integer BEQ_RESID_W    = 13;       // c(+1) regressor 8x(k-1) - L*a(k-1), quarter y LSBs
localparam integer BEQ_RESID_GRAD_W = 16;     // c(+1) update sum of the sampled lanes
localparam integer BEQ_MU_W       = 4;        // gear step shift, 0 to 15
localparam integer BEQ_U_LOG2_W   = 3;        // a set every 2^U_LOG2 adaptation words
localparam integer BEQ_FAST_W     = 16;       // fast-gear sets
localparam integer BEQ_LAT_UPDATE = 11;       // update edge of an adaptation word

// MONITORS
localparam integer BEQ_ERR_SAT    = 1023;     // |e| saturates here before the square
localparam integer BEQ_ERR_SQ_W   = 20;
localparam integer BEQ_MSE_W      = 32;       // window sum, saturating
localparam integer BEQ_WIN_W      = 4;        // WIN_LOG2 and PERIOD_LOG2
localparam integer BEQ_SETTLE_W   = 16;
localparam integer BEQ_WINDOWS_W  = 16;
localparam integer BEQ_LAT_MON    = 10;       // monitor takes the word
localparam integer BEQ_LAT_MSE    = 12;       // MSE loads after the window's last word
localparam integer BEQ_LAT_DISAGREE = BEQ_LAT_DATA_MLSD + 2;

// MODES
localparam BEQ_MODE_DFE  = 1'b0;
localparam BEQ_MODE_MLSD = 1'b1;
