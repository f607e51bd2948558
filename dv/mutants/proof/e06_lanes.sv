module e06_lanes (
    clk,
    rst_n,
    y_data,
    y_valid,
    y_level,
    y_isi,
    dac_code,
    thr_enable
);

  `include "beq_defs.vh"

  // The changed check refuses only 16 lanes, so the copies are compared at
  // 32 lanes, the smallest build that both elaborate.
  localparam integer LANES = 32;
  localparam integer SAMPLES = LANES / BEQ_SAMPLE_STRIDE;

  input wire clk;
  input wire rst_n;
  input wire [BEQ_Y_W*LANES-1:0] y_data;
  input wire y_valid;
  input wire [BEQ_LEVEL_W-1:0] y_level;
  input wire [BEQ_ISI_W-1:0] y_isi;
  input wire [BEQ_CODE_W-1:0] dac_code;
  input wire thr_enable;

  // FIRST CYCLE
  // The datapath flops have no reset. Outputs are compared once the reset has
  // been applied and four edges have passed, when both copies hold the same
  // inputs.
  reg [2:0] edges = 3'd0;
  reg       reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (edges != 3'd4) edges <= edges + 3'd1;
  end

  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* if (first) assume (!rst_n);

  wire [BEQ_DEC_W*LANES-1:0] gold_dec, dec;
  wire [LANES-1:0] gold_err, err;
  wire [LANES-1:0] gold_esign, esign;
  wire gold_valid, valid;
  wire [BEQ_PHASE_W-1:0] gold_phase, phase;
  wire [BEQ_DEC_W-1:0] gold_prior, prior;
  wire [BEQ_Y_W*SAMPLES-1:0] gold_sample_y, sample_y;
  wire [BEQ_LEVEL_W-1:0] gold_level, level;
  wire [BEQ_ISI_W-1:0] gold_isi, isi;
  wire gold_gate, gate;

  beq_dfe_gold #(
      .LANES(LANES)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .y_data    (y_data),
      .y_valid   (y_valid),
      .y_level   (y_level),
      .y_isi     (y_isi),
      .dac_code  (dac_code),
      .thr_enable(thr_enable),
      .dfe_dec     (gold_dec),
      .dfe_err     (gold_err),
      .dfe_esign   (gold_esign),
      .dfe_valid   (gold_valid),
      .dfe_phase   (gold_phase),
      .dfe_prior   (gold_prior),
      .dfe_sample_y(gold_sample_y),
      .dfe_level   (gold_level),
      .dfe_isi     (gold_isi),
      .thr_gate    (gold_gate)
  );

  beq_dfe #(
      .LANES(LANES)
  ) u_changed (
      .clk       (clk),
      .rst_n     (rst_n),
      .y_data    (y_data),
      .y_valid   (y_valid),
      .y_level   (y_level),
      .y_isi     (y_isi),
      .dac_code  (dac_code),
      .thr_enable(thr_enable),
      .dfe_dec     (dec),
      .dfe_err     (err),
      .dfe_esign   (esign),
      .dfe_valid   (valid),
      .dfe_phase   (phase),
      .dfe_prior   (prior),
      .dfe_sample_y(sample_y),
      .dfe_level   (level),
      .dfe_isi     (isi),
      .thr_gate    (gate)
  );

  // The error bits load only under the threshold gate and have no reset, so
  // they are compared once the gate has loaded them.
  reg err_loaded = 1'b0;

  always @(posedge clk) if (gold_gate) err_loaded <= 1'b1;

  always @* begin
    if (reset_seen && edges == 3'd4) begin
      assert (dec == gold_dec);
      if (err_loaded) assert (err == gold_err);
      assert (esign == gold_esign);
      assert (valid == gold_valid);
      assert (phase == gold_phase);
      assert (prior == gold_prior);
      assert (sample_y == gold_sample_y);
      assert (level == gold_level);
      assert (isi == gold_isi);
      assert (gate == gold_gate);
    end
  end

endmodule
