`timescale 1ps / 1fs

module blt_tx_monitor (
  input wire         tx_clk,
  input wire         tx_rst_n,
  input wire [223:0] ser_tx_sym,
  input wire [31:0]  pcs_count,
  input wire         tx_mission
);

  `include "blt_frame.vh"

  int          errors = 0;
  int unsigned frames = 0;
  int unsigned pcs_words = 0;
  int unsigned seed_frames = 0;               // frames that restarted the PRBS
  int          pcs_latency = -1;
  int          release_edges = 0;             // rising edges since the reset pin rose
  logic [31:0] first_count;                   // PCS word presented in the first cycle out of reset
  bit          expect_first = 0;
  bit          word_seen = 0;                 // a non-zero word since the reset
  bit          check_first = 1;

  logic [30:0] prbs_window;
  int          frame_word = -1;               // index of the last frame word, -1 outside frames
  bit          last_was_trailer = 0;

  function automatic logic prbs_next();
    logic bit_out;
    bit_out = prbs_window[0];
    prbs_window = {prbs_window[0] ^ prbs_window[3], prbs_window[30:1]};
    return bit_out;
  endfunction

  function automatic bit is_marker_word(logic [223:0] word);
    for (int s = 0; s < MARKER_LEN; s++)
      if (word[2*s+1] != MARKER[31-s] || word[2*s]) return 0;
    return 1;
  endfunction

  // The PCS source sends a period-4 pattern on the symbol MSBs, which can never
  // hold the marker, and its word count on the LSBs.
  function automatic bit pcs_decode(logic [223:0] word, output logic [31:0] count);
    for (int l = 0; l < 32; l++) count[l] = word[2*l];
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] phase;
      phase = 2'(count + 32'(l));
      if (word[2*l+1] != phase[1] || word[2*l] != count[l % 32]) return 0;
    end
    return 1;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("serializer port: %s", what);
  endtask

  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      frame_word = -1;
      last_was_trailer = 0;
      release_edges = 0;
      expect_first = 1;
      word_seen = 0;
    end else begin
      logic [223:0] word;
      logic [31:0]  count;
      bit           pcs;
      word = ser_tx_sym;
      release_edges++;
      if (release_edges == 3) first_count = pcs_count;

      if (frame_word >= 0 && frame_word < TRAILER_WORD) begin
        frame_word++;
      end else if (is_marker_word(word)) begin
        frame_word = 0;
        frames++;
        if (!last_was_trailer) begin
          prbs_window = '1;
          seed_frames++;
        end
      end else begin
        frame_word = -1;
      end

      if (frame_word >= 0) begin
        word_seen = 1;
        expect_first = 0;
        for (int l = 0; l < LANES; l++) begin
          logic msb;
          logic lsb;
          int   symbol;
          msb = prbs_next();
          lsb = prbs_next();
          symbol = frame_word * LANES + l;
          if (symbol >= PRBS_FIRST && symbol < TRAILER_FIRST && word[2*l +: 2] != {msb, lsb}) begin
            fail($sformatf("PRBS mismatch at frame word %0d lane %0d", frame_word, l));
            break;
          end
        end
        if (tx_mission && frame_word > 0 && frame_word < TRAILER_WORD)
          fail($sformatf("tx_mission set inside a frame at word %0d", frame_word));
        last_was_trailer = (frame_word == TRAILER_WORD);
      end else begin
        last_was_trailer = 0;
        pcs = pcs_decode(word, count);
        if (word == '0 && !word_seen && release_edges <= 4) begin
          // reset value while the synchronized reset and output register clear
        end else if (!pcs) begin
          fail("word is neither a whole training frame nor PCS data");
        end else begin
          int latency;
          word_seen = 1;
          pcs_words++;
          latency = int'(pcs_count - count);
          if (pcs_latency < 0) pcs_latency = latency;
          else if (latency != pcs_latency) fail($sformatf("PCS latency %0d, was %0d", latency, pcs_latency));
          if (expect_first && check_first && count != first_count)
            fail($sformatf("first PCS word after reset is word %0d, expected %0d", count, first_count));
          expect_first = 0;
        end
      end
    end
  end

endmodule
