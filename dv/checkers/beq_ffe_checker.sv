module beq_ffe_checker (
    clk,
    rst_n,
    adc_valid,
    coef_level,
    coef_h1,
    y_valid,
    y_level,
    y_isi
);

  `include "beq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic adc_valid;
  input logic [BEQ_LEVEL_W-1:0] coef_level;
  input logic [BEQ_H1_W-1:0] coef_h1;
  input logic y_valid;
  input logic [BEQ_LEVEL_W-1:0] y_level;
  input logic [BEQ_ISI_W-1:0] y_isi;

  localparam int SEEN = BEQ_LAT_FFE + 1;  // edges from the input word to its y, sampled

  // P = round(L * h1) in quarter y LSBs, half up
  function automatic logic [BEQ_ISI_W-1:0] isi_of(logic [BEQ_LEVEL_W-1:0] level, logic [BEQ_H1_W-1:0] h1);
    logic signed [BEQ_LEVEL_W+BEQ_H1_W:0] product = $signed({1'b0, level}) * $signed(h1);
    logic signed [BEQ_LEVEL_W+BEQ_H1_W:0] rounded = (product + (1 <<< (BEQ_H1_FRAC - 1))) >>> BEQ_H1_FRAC;
    return rounded[BEQ_ISI_W-1:0];
  endfunction

  int edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges <= 0;
    else if (edges != SEEN) edges <= edges + 1;
  end

  // ONE SET A WORD
  // The level and ISI term that leave with a word are those of the set
  // sampled with it. The formal proof shows the same for every output.
  assert property (@(posedge clk) disable iff (!rst_n)
      edges == SEEN |-> y_valid == $past(adc_valid, SEEN) && y_level == $past(coef_level, SEEN)
          && y_isi == isi_of($past(coef_level, SEEN), $past(coef_h1, SEEN)))
  else $error("beq_ffe: word left with the level or ISI term of another set");

endmodule
