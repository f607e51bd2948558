// Training framer with its PRBS31 source and the transmit mux.
module blt_framer (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire [  1:0] cap_mode,
    input  wire [ 15:0] cap_req,
    input  wire [ 15:0] cap_sts,
    input  wire [223:0] pcs_tx_sym,
    output wire [223:0] ser_tx_sym,
    output wire         tx_mission,
    output wire         gate_enable
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_frame.vh"
  `include "blt_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FIELDS_W = 2 * FIELD_W;
  localparam integer CRC_W = 16;
  localparam integer FIELD_WORD_INDEX = CAPTURE_WORD - 1;
  localparam integer LAST_WORD_INDEX = FRAME_WORDS - 1;
  localparam [WORD_IDX_W-1:0] FIRST_WORD = {WORD_IDX_W{1'b0}};
  localparam [WORD_IDX_W-1:0] FIELD_WORD = FIELD_WORD_INDEX[WORD_IDX_W-1:0];
  localparam [WORD_IDX_W-1:0] CRC_WORD = CAPTURE_WORD[WORD_IDX_W-1:0];
  localparam [WORD_IDX_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_IDX_W-1:0];
  localparam [WORD_IDX_W-1:0] TRAILER_AT = TRAILER_WORD[WORD_IDX_W-1:0];

  // MUX CONTROL
  // The mux turns to the framer one cycle after the gate opens, so that the
  // PRBS can take its seed, and turns back to the PCS only after word 11.
  reg  [WORD_IDX_W-1:0] word_q;
  reg                   framing_q;  // mux selects the framer
  reg                   starting_q;  // gate open, PRBS taking its seed
  reg                   mission_q;  // serializer register holds PCS symbols
  wire                  train_mode;
  wire                  last_word;

  assign train_mode = (cap_mode == MODE_TRAIN);
  assign last_word  = (word_q == LAST_WORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starting_q <= 1'b0;
      framing_q  <= 1'b0;
      word_q     <= FIRST_WORD;
      mission_q  <= 1'b0;
    end else begin
      starting_q <= train_mode & ~framing_q & ~starting_q;
      mission_q  <= ~framing_q;

      if (starting_q) begin
        framing_q <= 1'b1;
        word_q    <= FIRST_WORD;
      end else if (framing_q) begin
        if (last_word) begin
          framing_q <= train_mode;
          word_q    <= FIRST_WORD;
        end else begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  // CLOCK GATE
  // The gate stays open until the serializer register holds PCS symbols, so
  // that the enable is low only while tx_mission is high.
  wire gated_clk;

  assign gate_enable = starting_q | framing_q | ~mission_q;

  blt_clock_gate u_gate (
      .clk    (clk),
      .enable (gate_enable),
      .test_en(test_en),
      .gclk   (gated_clk)
  );

  // PRBS SOURCE
  wire [WORD_W-1:0] prbs_bits;

  blt_prbs31 u_prbs (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .enable (framing_q),
      .restart(starting_q),
      .bits   (prbs_bits)
  );

  // TRAILER FIELDS AND CRC
  // The fields are taken at the end of word 8 and the CRC at the end of
  // word 9, so word 11 reads registers only.
  reg  [FIELDS_W-1:0] fields_q;
  reg  [   CRC_W-1:0] crc_q;
  wire [   CRC_W-1:0] fields_crc;

  blt_crc16 u_crc (
      .data(fields_q),
      .crc (fields_crc)
  );

  always @(posedge gated_clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_q <= {FIELDS_W{1'b0}};
      crc_q    <= {CRC_W{1'b0}};
    end else begin
      if (framing_q && word_q == FIELD_WORD) begin
        fields_q <= {cap_req, cap_sts};
      end
      if (framing_q && word_q == CRC_WORD) begin
        crc_q <= fields_crc;
      end
    end
  end

  // FRAME WORD
  wire    [TRAILER_LEN-1:0] trailer;
  wire                      marker_word;
  wire                      trailer_word;
  reg     [     WORD_W-1:0] frame_word;
  integer                   lane;

  assign trailer      = {fields_q, crc_q};
  assign marker_word  = (word_q == FIRST_WORD);
  assign trailer_word = (word_q == TRAILER_AT);

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      frame_word[SYM_W*lane+1] = prbs_bits[SYM_W*lane];
      frame_word[SYM_W*lane]   = prbs_bits[SYM_W*lane+1];
    end

    if (marker_word) begin
      for (lane = 0; lane < MARKER_LEN; lane = lane + 1) begin
        frame_word[SYM_W*lane+:SYM_W] = MARKER[MARKER_LEN-1-lane] ? GRAY_L3 : GRAY_L0;
      end
    end

    if (trailer_word) begin
      for (lane = 0; lane < TRAILER_LEN; lane = lane + 1) begin
        frame_word[SYM_W*(TRAILER_LANE+lane)+:SYM_W] = trailer[TRAILER_LEN-1-lane] ? GRAY_L3 : GRAY_L0;
      end
    end
  end

  // SERIALIZER REGISTER
  reg [WORD_W-1:0] ser_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_q <= TX_RESET_WORD;
    end else if (framing_q) begin
      ser_q <= frame_word;
    end else begin
      ser_q <= pcs_tx_sym;
    end
  end

  assign ser_tx_sym = ser_q;
  assign tx_mission = mission_q;

endmodule
