// Clipped distances of the sixteen MLSD transitions for one sample.
module beq_mlsd_branch (
    sample,
    target,
    distance
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TRANSITIONS = BEQ_STATES * BEQ_STATES;
  localparam integer HALF_TARGETS = TRANSITIONS / 2;
  localparam integer TARGET_W = ((BEQ_LEVEL_W + 2 > BEQ_ISI_W + 1) ?
      BEQ_LEVEL_W + 2 : BEQ_ISI_W + 1) + 2;
  localparam integer WHOLE_W = TARGET_W - BEQ_LEVEL_FRAC;
  localparam integer HIGH_W = ((WHOLE_W > BEQ_Y_W) ? WHOLE_W : BEQ_Y_W) + 1;
  localparam integer DIFF_W = HIGH_W + BEQ_LEVEL_FRAC;
  localparam integer CLIP_W = $clog2(BEQ_DIFF_MAX + 1);
  localparam [CLIP_W-1:0] CLIP_MAX = BEQ_DIFF_MAX[CLIP_W-1:0];
  localparam [DIFF_W-1:0] DIFF_LIMIT = BEQ_DIFF_MAX[DIFF_W-1:0];

  input wire [BEQ_Y_W-1:0] sample;
  input wire [HALF_TARGETS*TARGET_W-1:0] target;  // p to q at index q*STATES+p
  output wire [TRANSITIONS*CLIP_W-1:0] distance;

  wire signed [HIGH_W-1:0] sample_wide = {{(HIGH_W - BEQ_Y_W) {sample[BEQ_Y_W-1]}}, sample};

  // The difference 4y - t is formed as its whole y LSBs, from an add as wide
  // as the sample, and its quarter fraction, which is that of -t. With
  // t = 4w + f, 4y - t = 4(y - w - (f != 0)) + (-f mod 4). The clip is
  // decided on the signed difference, and only the kept bits are negated.
  genvar t;
  generate
    for (t = 0; t < TRANSITIONS; t = t + 1) begin : g_transition
      // The upper half mirrors the lower one, t(-a, -b) = -t(a, b).
      localparam integer MIRROR = (t < HALF_TARGETS) ? t : TRANSITIONS - 1 - t;
      wire [TARGET_W-1:0] target_one = target[MIRROR*TARGET_W+:TARGET_W];
      wire signed [HIGH_W-1:0] target_whole = {
        {(HIGH_W - WHOLE_W) {target_one[TARGET_W-1]}}, target_one[TARGET_W-1:BEQ_LEVEL_FRAC]
      };
      wire [BEQ_LEVEL_FRAC-1:0] fraction = target_one[BEQ_LEVEL_FRAC-1:0];
      wire signed [HIGH_W-1:0] difference_whole;
      wire [BEQ_LEVEL_FRAC-1:0] quarter;

      if (t < HALF_TARGETS) begin : g_target
        wire signed [HIGH_W-1:0] borrow = {{(HIGH_W - 1) {1'b0}}, |fraction};
        assign difference_whole = sample_wide - target_whole - borrow;
        assign quarter          = -fraction;
      end else begin : g_mirror
        assign difference_whole = sample_wide + target_whole;
        assign quarter          = fraction;
      end

      wire [DIFF_W-1:0] difference = {difference_whole, quarter};
      wire negative = difference_whole[HIGH_W-1];
      wire over = negative ? (~difference >= DIFF_LIMIT) : (difference > DIFF_LIMIT);
      wire [CLIP_W-1:0] kept = difference[CLIP_W-1:0];
      assign distance[t*CLIP_W+:CLIP_W] = over ? CLIP_MAX : (negative ? -kept : kept);
    end
  endgenerate

endmodule
