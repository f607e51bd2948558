// Training frame, word and symbol geometry

localparam integer LANES          = 112;              // symbols per word
localparam integer SYM_W          = 2;                // bits per PAM4 symbol
localparam integer WORD_W         = LANES * SYM_W;    // 224
localparam integer FRAME_WORDS    = 12;
localparam integer FRAME_SYMS     = FRAME_WORDS * LANES;  // 1344
localparam integer WORD_IDX_W     = 4;

// FRAME LAYOUT (symbol indices within the frame)
localparam integer MARKER_LEN     = 32;
localparam integer PRBS_FIRST     = 32;
localparam integer TRAILER_FIRST  = 1296;
localparam integer TRAILER_LEN    = 48;
localparam integer TRAILER_WORD   = 11;
localparam integer TRAILER_LANE   = 64;               // first trailer symbol within word 11
localparam integer CAPTURE_WORD   = 9;                // framer samples the bundle at the start of this word

localparam [31:0]  MARKER         = 32'hECC7_8A4A;    // symbol 0 carries bit 31

// CRC-16, polynomial x^16 + x^12 + x^5 + 1, seed all ones, MSB first, no final inversion
localparam [15:0]  CRC_POLY       = 16'h1021;
localparam [15:0]  CRC_SEED       = 16'hFFFF;

// GRAY CODE ON THE SERIALIZER PORT (level index to line code)
localparam [1:0]   GRAY_L0        = 2'b00;
localparam [1:0]   GRAY_L1        = 2'b01;
localparam [1:0]   GRAY_L2        = 2'b11;
localparam [1:0]   GRAY_L3        = 2'b10;

// Serializer value while the transmit domain is in reset: level 0 on every lane
localparam [WORD_W-1:0] TX_RESET_WORD = {WORD_W{1'b0}};
