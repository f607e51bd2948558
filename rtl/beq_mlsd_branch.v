// Clipped distances of the sixteen MLSD transitions for one sample.
module beq_mlsd_branch (
    sample,
    target,
    tie,
    distance
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TRANSITIONS = BEQ_STATES * BEQ_STATES;
  localparam integer HALF_TARGETS = TRANSITIONS / 2;
  localparam integer TARGET_W = ((BEQ_LEVEL_W + 2 > BEQ_ISI_W + 1) ?
      BEQ_LEVEL_W + 2 : BEQ_ISI_W + 1) + 2 - BEQ_LEVEL_FRAC;
  localparam integer DIFF_W = ((TARGET_W > BEQ_Y_W) ? TARGET_W : BEQ_Y_W) + 1;
  localparam integer CLIP_W = $clog2(BEQ_DIFF_MAX + 1);
  localparam [CLIP_W-1:0] CLIP_MAX = BEQ_DIFF_MAX[CLIP_W-1:0];
  localparam [DIFF_W-1:0] DIFF_LIMIT = BEQ_DIFF_MAX[DIFF_W-1:0];

  input wire [BEQ_Y_W-1:0] sample;
  input wire [HALF_TARGETS*TARGET_W-1:0] target;  // p to q at index q*STATES+p
  input wire [HALF_TARGETS-1:0] tie;
  output wire [TRANSITIONS*CLIP_W-1:0] distance;

  wire signed [DIFF_W-1:0] sample_wide = {{(DIFF_W - BEQ_Y_W) {sample[BEQ_Y_W-1]}}, sample};

  genvar t;
  generate
    for (t = 0; t < TRANSITIONS; t = t + 1) begin : g_transition
      // The upper half mirrors the lower one, T(-a, -b) = tie - T(a, b).
      localparam integer MIRROR = (t < HALF_TARGETS) ? t : TRANSITIONS - 1 - t;
      wire [TARGET_W-1:0] target_one = target[MIRROR*TARGET_W+:TARGET_W];
      wire signed [DIFF_W-1:0] target_wide = {
        {(DIFF_W - TARGET_W) {target_one[TARGET_W-1]}}, target_one
      };
      wire signed [DIFF_W-1:0] tie_wide = {{(DIFF_W - 1) {1'b0}}, tie[MIRROR]};
      wire signed [DIFF_W-1:0] difference = (t < HALF_TARGETS) ?
          sample_wide - target_wide : sample_wide + target_wide - tie_wide;
      wire [DIFF_W-1:0] magnitude = difference[DIFF_W-1] ? -difference : difference;
      assign distance[t*CLIP_W+:CLIP_W] = (magnitude > DIFF_LIMIT) ? CLIP_MAX :
          magnitude[CLIP_W-1:0];
    end
  endgenerate

endmodule
