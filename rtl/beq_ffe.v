// Feed-forward equalizer, every lane of a word in parallel.
module beq_ffe #(
    parameter integer LANES    = 112,
    parameter integer FFE_POST = 5,
    parameter integer NTAPS    = FFE_POST + 3
) (
    clk,
    rst_n,
    adc_data,
    adc_valid,
    coef_taps,
    coef_level,
    coef_h1,
    y_data,
    y_valid,
    y_level,
    y_isi
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BEQ_ADC_W*LANES-1:0] adc_data;
  input wire adc_valid;
  input wire [BEQ_COEF_W*NTAPS-1:0] coef_taps;
  input wire [BEQ_LEVEL_W-1:0] coef_level;
  input wire [BEQ_H1_W-1:0] coef_h1;
  output reg [BEQ_Y_W*LANES-1:0] y_data;
  output reg y_valid;
  output reg [BEQ_LEVEL_W-1:0] y_level;
  output reg [BEQ_ISI_W-1:0] y_isi;

  localparam integer TAPS_W = NTAPS * BEQ_COEF_W;
  localparam integer DIGITS = (BEQ_ADC_W + 1) / 2;  // radix-4 digits of a sample
  localparam integer DIGIT_W = 3;  // one, two, negative
  localparam integer CODE_W = DIGITS * DIGIT_W;
  localparam integer CODED_WORD_W = LANES * CODE_W;
  localparam integer CODED_TAIL_W = FFE_POST * CODE_W;
  localparam integer CODED_NEXT_W = BEQ_FFE_PRE * CODE_W;
  localparam integer CODED_WINDOW_W = CODED_TAIL_W + CODED_WORD_W + CODED_NEXT_W;
  localparam integer MULTIPLE_W = BEQ_COEF_W + 1;  // the tap or twice the tap
  localparam integer TREE_LEVELS = BEQ_SUM_W - BEQ_PROD_W;
  localparam integer MAIN_TAP = BEQ_FFE_PRE;
  localparam [TAPS_W-1:0] TAPS_RESET = {{(TAPS_W - BEQ_COEF_W) {1'b0}}, BEQ_MAIN_RESET} << (MAIN_TAP * BEQ_COEF_W);
  localparam integer PRODUCT_H1_W = BEQ_LEVEL_W + BEQ_H1_W + 1;
  localparam [PRODUCT_H1_W-1:0] ISI_HALF = 1 << (BEQ_H1_FRAC - 1);
  localparam integer SIDE_W = 1 + BEQ_LEVEL_W + BEQ_ISI_W;
  localparam integer SIDE_STAGES = 3;
  localparam [SIDE_W-1:0] SIDE_RESET = {1'b0, BEQ_LEVEL_RESET, {BEQ_ISI_W{1'b0}}};
  localparam [BEQ_SUM_W-1:0] ROUND_HALF = 1 << (BEQ_Y_SHIFT - 1);
  localparam integer SHIFTED_W = BEQ_SUM_W - BEQ_Y_SHIFT;
  localparam signed [SHIFTED_W-1:0] Y_MAX = (1 << (BEQ_Y_W - 1)) - 1;
  localparam signed [SHIFTED_W-1:0] Y_MIN = -(1 << (BEQ_Y_W - 1));

  // BOOTH RECODING
  // Each sample is recoded into radix-4 digits in -2 to 2 as it is
  // registered, so the digit decode is off the multiply cycle and every
  // product is a sum of selected multiples of its tap. A negative digit
  // inverts its multiple, and the missing ones are added back with the sum.
  function [CODE_W-1:0] recode;
    input [BEQ_ADC_W-1:0] sample;
    reg [2*DIGITS:0] padded;
    reg high;
    reg middle;
    reg low;
    integer digit;
    begin
      padded = {{(2 * DIGITS - BEQ_ADC_W) {sample[BEQ_ADC_W-1]}}, sample, 1'b0};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        high = padded[2*digit+2];
        middle = padded[2*digit+1];
        low = padded[2*digit];
        recode[digit*DIGIT_W+0] = middle ^ low;
        recode[digit*DIGIT_W+1] = (high & ~middle & ~low) | (~high & middle & low);
        recode[digit*DIGIT_W+2] = high;
      end
    end
  endfunction

  function [BEQ_PROD_W-1:0] booth_product;
    input [BEQ_COEF_W-1:0] coef;
    input [CODE_W-1:0] code;
    reg [MULTIPLE_W-1:0] single;
    reg [MULTIPLE_W-1:0] double;
    reg [MULTIPLE_W-1:0] term;
    reg [BEQ_PROD_W-1:0] correction;
    integer digit;
    begin
      single = {coef[BEQ_COEF_W-1], coef};
      double = {coef, 1'b0};
      booth_product = {BEQ_PROD_W{1'b0}};
      correction = {BEQ_PROD_W{1'b0}};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        term = ({MULTIPLE_W{code[digit*DIGIT_W+0]}} & single) |
            ({MULTIPLE_W{code[digit*DIGIT_W+1]}} & double);
        term = term ^ {MULTIPLE_W{code[digit*DIGIT_W+2]}};
        booth_product = booth_product +
            ({{(BEQ_PROD_W - MULTIPLE_W) {term[MULTIPLE_W-1]}}, term} << (2 * digit));
        correction[2*digit] = code[digit*DIGIT_W+2];
      end
      booth_product = booth_product + correction;
    end
  endfunction

  // BUILD OPTION CHECKS
  generate
    if ((LANES < 16) || (LANES > BEQ_MAX_LANES) || (LANES % 16 != 0)) begin : g_lanes_illegal
      beq_param_error_LANES_must_be_16_to_112_in_steps_of_16 u_param_error ();
    end
    if ((FFE_POST < 2) || (FFE_POST > BEQ_MAX_POST) || (NTAPS != FFE_POST + 3)) begin : g_post_illegal
      beq_param_error_FFE_POST_must_be_2_to_8 u_param_error ();
    end
  endgenerate

  // INPUT REGISTER, EDGE N
  wire [CODED_WORD_W-1:0] coded_word;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_recode
      assign coded_word[lane*CODE_W+:CODE_W] = recode(adc_data[lane*BEQ_ADC_W+:BEQ_ADC_W]);
    end
  endgenerate

  reg [CODED_WORD_W-1:0] sample_q;
  reg                    valid_s0;
  reg [      TAPS_W-1:0] taps_s0;
  reg [ BEQ_LEVEL_W-1:0] level_s0;
  reg [    BEQ_H1_W-1:0] h1_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= {CODED_WORD_W{1'b0}};
      valid_s0 <= 1'b0;
      taps_s0  <= TAPS_RESET;
      level_s0 <= BEQ_LEVEL_RESET;
      h1_s0    <= BEQ_H1_RESET;
    end else begin
      sample_q <= adc_valid ? coded_word : {CODED_WORD_W{1'b0}};
      valid_s0 <= adc_valid;
      taps_s0  <= coef_taps;
      level_s0 <= coef_level;
      h1_s0    <= coef_h1;
    end
  end

  // HISTORY AND SET, EDGE N+1
  // The word waits here for the first samples of the next word, which the
  // pre-cursor taps of its last lanes read straight from the input register.
  reg         [CODED_WORD_W-1:0] current_q;
  reg         [CODED_TAIL_W-1:0] tail_q;
  reg                            valid_s1;
  reg         [      TAPS_W-1:0] taps_s1;
  reg         [ BEQ_LEVEL_W-1:0] level_s1;
  reg         [   BEQ_ISI_W-1:0] isi_s1;

  wire signed [PRODUCT_H1_W-1:0] level_h1 = $signed({1'b0, level_s0}) * $signed(h1_s0);

  // The shift drops the fraction, and the top bit only repeats the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [PRODUCT_H1_W-1:0] isi_rounded = level_h1 + ISI_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= {CODED_WORD_W{1'b0}};
      tail_q    <= {CODED_TAIL_W{1'b0}};
      valid_s1  <= 1'b0;
      taps_s1   <= TAPS_RESET;
      level_s1  <= BEQ_LEVEL_RESET;
      isi_s1    <= {BEQ_ISI_W{1'b0}};
    end else begin
      current_q <= sample_q;
      tail_q    <= current_q[CODED_WORD_W-1-:CODED_TAIL_W];
      valid_s1  <= valid_s0;
      taps_s1   <= taps_s0;
      level_s1  <= level_s0;
      isi_s1    <= isi_rounded[BEQ_H1_FRAC+:BEQ_ISI_W];
    end
  end

  // Sample i of the window is symbol i - FFE_POST of the word.
  wire [ CODED_WINDOW_W-1:0] window = {sample_q[CODED_NEXT_W-1:0], current_q, tail_q};

  // PRODUCTS AND TREES
  // Products are registered at edge N+2 because every tap fans out to all
  // lanes. Tree levels 2 and 4 are registered at edges N+3 and N+4.
  wire [LANES*BEQ_SUM_W-1:0] sums;

  genvar tap;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [NTAPS*BEQ_PROD_W-1:0] products;
      reg  [NTAPS*BEQ_PROD_W-1:0] products_q;

      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
        wire [BEQ_COEF_W-1:0] coef = taps_s1[tap*BEQ_COEF_W+:BEQ_COEF_W];
        wire [    CODE_W-1:0] code = window[(FFE_POST+lane+BEQ_FFE_PRE-tap)*CODE_W+:CODE_W];
        assign products[tap*BEQ_PROD_W+:BEQ_PROD_W] = booth_product(coef, code);
      end

      always @(posedge clk) begin
        products_q <= products;
      end

      beq_adder_tree #(
          .INPUTS    (NTAPS),
          .IN_W      (BEQ_PROD_W),
          .LEVELS    (TREE_LEVELS),
          .REG_LEVELS(32'b1010),
          .OUT_W     (BEQ_SUM_W)
      ) u_tree (
          .clk   (clk),
          .in_bus(products_q),
          .sum   (sums[lane*BEQ_SUM_W+:BEQ_SUM_W])
      );
    end
  endgenerate

  // SIDE PIPELINE, EDGES N+2 TO N+4
  reg [SIDE_STAGES*SIDE_W-1:0] side_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q <= {SIDE_STAGES{SIDE_RESET}};
    end else begin
      side_q <= {side_q[(SIDE_STAGES-1)*SIDE_W-1:0], valid_s1, level_s1, isi_s1};
    end
  end

  wire [SIDE_W-1:0] side_s4 = side_q[(SIDE_STAGES-1)*SIDE_W+:SIDE_W];

  // ROUNDING AND SATURATION
  wire [LANES*BEQ_Y_W-1:0] y_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      // The shift drops the low bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [BEQ_SUM_W-1:0] rounded = sums[lane*BEQ_SUM_W+:BEQ_SUM_W] + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [SHIFTED_W-1:0] shifted = rounded[BEQ_SUM_W-1:BEQ_Y_SHIFT];
      assign y_next[lane*BEQ_Y_W+:BEQ_Y_W] = (shifted > Y_MAX) ? Y_MAX[BEQ_Y_W-1:0] :
          (shifted < Y_MIN) ? Y_MIN[BEQ_Y_W-1:0] : shifted[BEQ_Y_W-1:0];
    end
  endgenerate

  // OUTPUTS, EDGE N+5
  always @(posedge clk) begin
    y_data <= y_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_valid <= 1'b0;
      y_level <= BEQ_LEVEL_RESET;
      y_isi   <= {BEQ_ISI_W{1'b0}};
    end else begin
      {y_valid, y_level, y_isi} <= side_s4;
    end
  end

endmodule
