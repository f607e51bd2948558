// PRBS31 generator producing one word of training bits per enabled cycle.
module blt_prbs31 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enable,
    input  wire         restart,
    output wire [223:0] bits
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PRBS_ORDER = 31;
  localparam integer PRBS_TAP = 28;
  localparam [PRBS_ORDER-1:0] PRBS_SEED = {PRBS_ORDER{1'b1}};

  // WORD STEP
  // Bit k of a word is sequence bit 224j + k. The next word follows from the
  // last 31 bits of the present one through b[n] = b[n-31] ^ b[n-28].
  function [WORD_W-1:0] prbs_step;
    input [PRBS_ORDER-1:0] tail;
    reg     [WORD_W+PRBS_ORDER-1:0] sequence_bits;
    integer                         n;
    begin
      sequence_bits                 = {(WORD_W + PRBS_ORDER) {1'b0}};
      sequence_bits[PRBS_ORDER-1:0] = tail;
      for (n = PRBS_ORDER; n < WORD_W + PRBS_ORDER; n = n + 1) begin
        sequence_bits[n] = sequence_bits[n-PRBS_ORDER] ^ sequence_bits[n-PRBS_TAP];
      end
      prbs_step = sequence_bits[WORD_W+PRBS_ORDER-1:PRBS_ORDER];
    end
  endfunction

  // First word, which starts with the seed itself
  function [WORD_W-1:0] prbs_first_word;
    input [PRBS_ORDER-1:0] seed;
    reg     [WORD_W-1:0] sequence_bits;
    integer              n;
    begin
      sequence_bits                 = {WORD_W{1'b0}};
      sequence_bits[PRBS_ORDER-1:0] = seed;
      for (n = PRBS_ORDER; n < WORD_W; n = n + 1) begin
        sequence_bits[n] = sequence_bits[n-PRBS_ORDER] ^ sequence_bits[n-PRBS_TAP];
      end
      prbs_first_word = sequence_bits;
    end
  endfunction

  localparam [WORD_W-1:0] FIRST_WORD = prbs_first_word(PRBS_SEED);

  // WORD REGISTER
  reg  [WORD_W-1:0] word_q;
  wire [WORD_W-1:0] next_word;

  assign next_word = prbs_step(word_q[WORD_W-1:WORD_W-PRBS_ORDER]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= FIRST_WORD;
    end else if (restart) begin
      word_q <= FIRST_WORD;
    end else if (enable) begin
      word_q <= next_word;
    end
  end

  assign bits = word_q;

endmodule
