module beq_dfe_checker #(
    parameter LANES = 112
) (
    clk,
    rst_n,
    y_data,
    y_valid,
    y_level,
    y_isi,
    dfe_dec,
    dfe_esign,
    dfe_valid,
    dfe_prior,
    dfe_level,
    dfe_isi
);

  `include "beq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [BEQ_Y_W*LANES-1:0] y_data;
  input logic y_valid;
  input logic [BEQ_LEVEL_W-1:0] y_level;
  input logic [BEQ_ISI_W-1:0] y_isi;
  input logic [BEQ_DEC_W*LANES-1:0] dfe_dec;
  input logic [LANES-1:0] dfe_esign;
  input logic dfe_valid;
  input logic [BEQ_DEC_W-1:0] dfe_prior;
  input logic [BEQ_LEVEL_W-1:0] dfe_level;
  input logic [BEQ_ISI_W-1:0] dfe_isi;

  localparam int STAGES = BEQ_LAT_DFE - BEQ_LAT_FFE - 1;  // y in, then the last stage before the port

  // WORD DELAY
  logic [BEQ_Y_W*LANES-1:0] y_word  [STAGES];
  logic [  BEQ_LEVEL_W-1:0] level_word[STAGES];
  logic [    BEQ_ISI_W-1:0] isi_word[STAGES];
  logic [       STAGES-1:0] valid_word;

  always_ff @(posedge clk) begin
    y_word[0]     <= y_data;
    level_word[0] <= y_level;
    isi_word[0]   <= y_isi;
    for (int stage = 1; stage < STAGES; stage++) begin
      y_word[stage]     <= y_word[stage-1];
      level_word[stage] <= level_word[stage-1];
      isi_word[stage]   <= isi_word[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_word <= '0;
    else valid_word <= {valid_word[STAGES-2:0], y_valid};
  end

  // SERIAL RECURSION
  // z(k) = 4y(k) - P*a(k-1) and d(k) = [z >= -2L] + [z >= 0] + [z >= 2L],
  // with a(k-1) carried across words and held over invalid ones.
  logic [1:0] last;
  logic [BEQ_DEC_W*LANES-1:0] dec_next;
  logic [LANES-1:0] esign_next;

  always_comb begin
    int level;
    int isi;
    int previous;
    int z;
    int decision;
    level = int'(level_word[STAGES-1]);
    isi = int'($signed(isi_word[STAGES-1]));
    previous = int'(last);
    for (int lane = 0; lane < LANES; lane++) begin
      z = 4 * int'($signed(y_word[STAGES-1][lane*BEQ_Y_W+:BEQ_Y_W])) - isi * (2 * previous - 3);
      decision = int'(z >= -2 * level) + int'(z >= 0) + int'(z >= 2 * level);
      dec_next[lane*BEQ_DEC_W+:BEQ_DEC_W] = 2'(decision);
      esign_next[lane] = z - level * (2 * decision - 3) < 0;
      previous = decision;
    end
  end

  logic [BEQ_DEC_W*LANES-1:0] dec_expected;
  logic [LANES-1:0] esign_expected;
  logic [1:0] prior_expected;
  logic [BEQ_LEVEL_W-1:0] level_expected;
  logic [BEQ_ISI_W-1:0] isi_expected;
  logic valid_expected;

  always_ff @(posedge clk) begin
    dec_expected   <= dec_next;
    esign_expected <= esign_next;
    prior_expected <= last;
    level_expected <= level_word[STAGES-1];
    isi_expected   <= isi_word[STAGES-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last           <= 2'd0;
      valid_expected <= 1'b0;
    end else begin
      valid_expected <= valid_word[STAGES-1];
      if (valid_word[STAGES-1]) last <= dec_next[BEQ_DEC_W*(LANES-1)+:BEQ_DEC_W];
    end
  end

  // PROPERTIES
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid == valid_expected)
  else $error("DFE valid out of step with its word");

  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid |-> dfe_dec == dec_expected)
  else $error("DFE decisions differ from the serial recursion");

  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid |-> dfe_prior == prior_expected)
  else $error("DFE previous decision of lane 0 differs from the serial recursion");

  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid |-> dfe_esign == esign_expected)
  else $error("DFE error signs differ from the serial recursion");

  assert property (@(posedge clk) disable iff (!rst_n)
      dfe_valid |-> dfe_level == level_expected && dfe_isi == isi_expected)
  else $error("DFE word left with another word's L or P");

endmodule
