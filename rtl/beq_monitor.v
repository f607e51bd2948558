// Window monitors of the sampled lanes: squared error, DFE/MLSD disagreement and the settled flag.
module beq_monitor #(
    parameter integer LANES    = 112,
    parameter integer FFE_POST = 5,
    parameter integer NTAPS    = FFE_POST + 3,
    parameter integer NCOEF    = NTAPS + 2
) (
    clk,
    rst_n,
    test_en,
    mon_enable,
    win_log2,
    period_log2,
    mse_threshold,
    settle_sets,
    dfe_dec,
    dfe_valid,
    dfe_prior,
    dfe_sample_y,
    dfe_level,
    dfe_isi,
    pcs_dec,
    pcs_valid,
    pcs_mlsd,
    coef,
    boundary,
    restart,
    mse,
    disagree,
    windows,
    settled,
    settled_event,
    mse_event,
    gate_enable
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SAMPLED = LANES / BEQ_SAMPLE_STRIDE;

  input wire clk;
  input wire rst_n;
  input wire test_en;

  // control from the registers
  input wire mon_enable;
  input wire [BEQ_WIN_W-1:0] win_log2;
  input wire [BEQ_WIN_W-1:0] period_log2;
  input wire [BEQ_MSE_W-1:0] mse_threshold;
  input wire [BEQ_SETTLE_W-1:0] settle_sets;

  // DFE port and samples, edge n+9
  input wire [BEQ_DEC_W*LANES-1:0] dfe_dec;
  input wire dfe_valid;
  input wire [BEQ_DEC_W-1:0] dfe_prior;
  input wire [BEQ_Y_W*SAMPLED-1:0] dfe_sample_y;
  input wire [BEQ_LEVEL_W-1:0] dfe_level;
  input wire [BEQ_ISI_W-1:0] dfe_isi;

  // data port, word n at edge n+42 in MLSD mode
  input wire [BEQ_DEC_W*LANES-1:0] pcs_dec;
  input wire pcs_valid;
  input wire pcs_mlsd;

  // adaptation
  input wire [BEQ_COEF_W*NCOEF-1:0] coef;
  input wire boundary;
  input wire restart;

  // results
  output wire [BEQ_MSE_W-1:0] mse;  // loads at edge n+12 for the window's last word n
  output wire [BEQ_MSE_W-1:0] disagree;  // loads at edge n+44
  output wire [BEQ_WINDOWS_W-1:0] windows;  // adds one with each MSE load, wraps
  output wire settled;
  output reg settled_event;  // high in the cycle after the edge at which settled rose
  output reg mse_event;  // high in the cycle after an MSE load whose sum is above mse_threshold
  output wire gate_enable;  // beq_gate_mon

  localparam integer GROUP_W = BEQ_SAMPLE_STRIDE * BEQ_DEC_W;
  localparam integer COUNT_W = (1 << BEQ_WIN_W) - 1;  // positions of the longest period
  localparam integer CLIP_W = $clog2(BEQ_ERR_SAT + 1) + 1;  // clipped error, signed
  localparam integer ERR_LOW_VALUE = -BEQ_ERR_SAT;
  localparam signed [BEQ_Z_W-1:0] ERR_HIGH = BEQ_ERR_SAT[BEQ_Z_W-1:0];
  localparam signed [BEQ_Z_W-1:0] ERR_LOW = ERR_LOW_VALUE[BEQ_Z_W-1:0];
  localparam integer FLIGHT = BEQ_LAT_DISAGREE - BEQ_LAT_MON;  // edges a window word keeps the gate open
  localparam integer FLIGHT_W = $clog2(FLIGHT + 1);
  localparam [FLIGHT_W-1:0] FLIGHT_LOAD = FLIGHT[FLIGHT_W-1:0];
  localparam integer TREE_IN_W = BEQ_ERR_SQ_W + 1;
  localparam integer TREE_LEVELS = (SAMPLED > 1) ? $clog2(SAMPLED) : 1;
  localparam integer TREE_OUT_W = TREE_IN_W + TREE_LEVELS;
  localparam integer MISMATCH_W = $clog2(SAMPLED + 1);
  localparam integer DISAGREE_W = COUNT_W + MISMATCH_W;
  localparam integer SAMPLE_DEC_W = SAMPLED * BEQ_DEC_W;
  localparam integer PRODUCTS_W = 4 * BEQ_Z_W;
  localparam integer LINE_DEPTH = BEQ_LAT_DATA_MLSD - BEQ_LAT_MON;
  localparam integer ENTRY_W = SAMPLE_DEC_W + BEQ_PHASE_W;
  localparam integer MAIN_TAP = BEQ_FFE_PRE;
  localparam [BEQ_MSE_W-1:0] MSE_MAX = {BEQ_MSE_W{1'b1}};
  localparam integer LOW_W = TREE_OUT_W - 1;  // word sum without its sign
  localparam integer HIGH_W = BEQ_MSE_W - LOW_W;

  // Tags of a word in flight
  localparam integer TAG_WINDOW = 0;
  localparam integer TAG_FIRST = 1;
  localparam integer TAG_LAST = 2;
  localparam integer TAG_W = 3;

  // BUILD OPTION CHECKS
  generate
    if ((LANES < 16) || (LANES > BEQ_MAX_LANES) || (LANES % 16 != 0)) begin : g_lanes_illegal
      beq_param_error_LANES_must_be_16_to_112_in_steps_of_16 u_param_error ();
    end
    if ((FFE_POST < 2) || (FFE_POST > BEQ_MAX_POST) || (NTAPS != FFE_POST + 3) ||
        (NCOEF != NTAPS + 2)) begin : g_post_illegal
      beq_param_error_FFE_POST_must_be_2_to_8 u_param_error ();
    end
  endgenerate

  // CLOCK GATE
  wire gclk;

  blt_clock_gate u_gate (
      .clk    (clk),
      .enable (gate_enable),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // WINDOW POSITION, EDGE N+10
  // The count is kept over the longest period, so that a position modulo any
  // shorter period is its low bits.
  reg [COUNT_W-1:0] count_q;
  wire [BEQ_WIN_W-1:0] span_log2 = (period_log2 > win_log2) ? period_log2 : win_log2;
  wire [COUNT_W-1:0] span_mask = ~({COUNT_W{1'b1}} << span_log2);
  wire [COUNT_W-1:0] win_mask = ~({COUNT_W{1'b1}} << win_log2);
  wire [COUNT_W-1:0] position = count_q & span_mask;
  wire take_window = mon_enable & dfe_valid & ~|(position & ~win_mask);
  wire [TAG_W-1:0] take_tags;

  assign take_tags[TAG_WINDOW] = take_window;
  assign take_tags[TAG_FIRST]  = take_window & ~|position;
  assign take_tags[TAG_LAST]   = take_window & ((position & win_mask) == win_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (!mon_enable) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (dfe_valid) begin
      count_q <= count_q + 1'b1;
    end
  end

  // VALID-WORD PHASE
  // The phase of the word on the DFE port is counted here from the port's
  // valid, as the DFE counts it, and kept one-hot as well, so that the lane
  // selects come from flops.
  reg [BEQ_PHASE_W-1:0] phase_q;
  reg [BEQ_SAMPLE_STRIDE-1:0] phase_hot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= {BEQ_PHASE_W{1'b0}};
      phase_hot_q <= {{(BEQ_SAMPLE_STRIDE - 1) {1'b0}}, 1'b1};
    end else if (dfe_valid) begin
      phase_q     <= phase_q + 1'b1;
      phase_hot_q <= {phase_hot_q[BEQ_SAMPLE_STRIDE-2:0], phase_hot_q[BEQ_SAMPLE_STRIDE-1]};
    end
  end

  function [BEQ_DEC_W-1:0] select_dec(input [GROUP_W-1:0] lanes, input [BEQ_SAMPLE_STRIDE-1:0] hot);
    integer lane;
    begin
      select_dec = {BEQ_DEC_W{1'b0}};
      for (lane = 0; lane < BEQ_SAMPLE_STRIDE; lane = lane + 1) begin
        select_dec = select_dec | (lanes[lane*BEQ_DEC_W+:BEQ_DEC_W] & {BEQ_DEC_W{hot[lane]}});
      end
    end
  endfunction

  // ERRORS OF THE SAMPLED LANES
  // L and P times each amplitude, indexed by the level index.
  wire signed [BEQ_Z_W-1:0] level_one = {{(BEQ_Z_W - BEQ_LEVEL_W) {1'b0}}, dfe_level};
  wire signed [BEQ_Z_W-1:0] level_three = level_one + (level_one <<< 1);
  wire signed [BEQ_Z_W-1:0] isi_one = {{(BEQ_Z_W - BEQ_ISI_W) {dfe_isi[BEQ_ISI_W-1]}}, dfe_isi};
  wire signed [BEQ_Z_W-1:0] isi_three = isi_one + (isi_one <<< 1);
  wire [PRODUCTS_W-1:0] level_products = {level_three, level_one, -level_one, -level_three};
  wire [PRODUCTS_W-1:0] isi_products = {isi_three, isi_one, -isi_one, -isi_three};

  // The error is clipped to +-1023 with its sign, whose square is that of
  // |e| saturated at 1023, so no absolute value is taken before the take
  // register.
  wire [SAMPLED*CLIP_W-1:0] clipped;
  wire [SAMPLE_DEC_W-1:0] sample_dec;

  genvar group;
  generate
    for (group = 0; group < SAMPLED; group = group + 1) begin : g_error
      // The group's 16 decisions with the one before its lane 0 below them.
      wire [GROUP_W+BEQ_DEC_W-1:0] extended;
      wire [BEQ_DEC_W-1:0] decision = select_dec(extended[BEQ_DEC_W+:GROUP_W], phase_hot_q);
      wire [BEQ_DEC_W-1:0] prior = select_dec(extended[0+:GROUP_W], phase_hot_q);
      wire [BEQ_Y_W-1:0] y_lane = dfe_sample_y[group*BEQ_Y_W+:BEQ_Y_W];
      wire signed [BEQ_Z_W-1:0] sample = {
        {(BEQ_Z_W - BEQ_Y_W - BEQ_LEVEL_FRAC) {y_lane[BEQ_Y_W-1]}}, y_lane, {BEQ_LEVEL_FRAC{1'b0}}
      };
      wire signed [BEQ_Z_W-1:0] isi_term = isi_products[prior*BEQ_Z_W+:BEQ_Z_W];
      wire signed [BEQ_Z_W-1:0] level_term = level_products[decision*BEQ_Z_W+:BEQ_Z_W];
      wire signed [BEQ_Z_W-1:0] error = sample - isi_term - level_term;
      wire too_high = error > ERR_HIGH;
      wire too_low = error < ERR_LOW;

      if (group == 0) begin : g_first
        assign extended = {dfe_dec[GROUP_W-1:0], dfe_prior};
      end else begin : g_next
        assign extended = dfe_dec[group*GROUP_W-BEQ_DEC_W+:GROUP_W+BEQ_DEC_W];
      end

      assign clipped[group*CLIP_W+:CLIP_W] = too_high ? ERR_HIGH[CLIP_W-1:0] :
          too_low ? ERR_LOW[CLIP_W-1:0] : error[CLIP_W-1:0];
      assign sample_dec[group*BEQ_DEC_W+:BEQ_DEC_W] = decision;
    end
  endgenerate

  // TAKE STAGE, EDGE N+10
  reg [SAMPLED*CLIP_W-1:0] clipped_t;

  always @(posedge gclk) begin
    clipped_t <= clipped;
  end

  // DELAY LINE TO THE DATA PORT
  // Entry 0 is loaded at edge n+10 and entry k at edge n+10+k, so the last
  // entry meets the data port word of the same edge n+42. Only the tags are
  // reset, because they load the results.
  reg [(LINE_DEPTH+1)*ENTRY_W-1:0] line_q;
  reg [  (LINE_DEPTH+1)*TAG_W-1:0] line_tags_q;

  always @(posedge gclk) begin
    line_q <= {line_q[LINE_DEPTH*ENTRY_W-1:0], phase_q, sample_dec};
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      line_tags_q <= {((LINE_DEPTH + 1) * TAG_W) {1'b0}};
    end else begin
      line_tags_q <= {line_tags_q[LINE_DEPTH*TAG_W-1:0], take_tags};
    end
  end


  wire [TAG_W-1:0] tags_t = line_tags_q[TAG_W-1:0];

  // SUM OF SQUARES, EDGE N+11
  wire [SAMPLED*TREE_IN_W-1:0] squares;

  generate
    for (group = 0; group < SAMPLED; group = group + 1) begin : g_square
      wire signed [CLIP_W-1:0] value = clipped_t[group*CLIP_W+:CLIP_W];
      wire signed [BEQ_ERR_SQ_W-1:0] square = value * value;  // at most 1023^2
      assign squares[group*TREE_IN_W+:TREE_IN_W] = {1'b0, square};
    end
  endgenerate

  // The tree registers its last level at edge n+11. Its top bit is the
  // sign, always 0 here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_OUT_W-1:0] square_sum_s;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     TAG_W-1:0] tags_s;

  beq_adder_tree #(
      .INPUTS    (SAMPLED),
      .IN_W      (TREE_IN_W),
      .LEVELS    (TREE_LEVELS),
      .REG_LEVELS(32'd1 << (TREE_LEVELS - 1))
  ) u_square_tree (
      .clk   (gclk),
      .in_bus(squares),
      .sum   (square_sum_s)
  );

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      tags_s <= {TAG_W{1'b0}};
    end else begin
      tags_s <= tags_t;
    end
  end

  // WINDOW SUM AND MSE, EDGE N+12
  // The sum clears one edge early, while the first word of a window is in
  // the take stage, to keep a select off the add. A word of the previous
  // window in the last stage then loads MSE alone.
  reg [BEQ_MSE_W-1:0] sum_q;
  reg [BEQ_MSE_W-1:0] mse_q;
  reg [BEQ_WINDOWS_W-1:0] windows_q;
  wire [LOW_W-1:0] word_sum = square_sum_s[LOW_W-1:0];
  wire mse_load = tags_s[TAG_WINDOW] & tags_s[TAG_LAST];

  // The add spans the word sum's width only. The upper part takes its
  // increment, computed beside the add, on a carry. The add itself selects
  // its upper half by the carry out of the lower one, and the halves are
  // kept so that synthesis does not chain them into one ripple.
  localparam integer FIRST_W = LOW_W / 2;
  localparam integer SECOND_W = LOW_W - FIRST_W;

  wire [LOW_W-1:0] sum_low = sum_q[LOW_W-1:0];
  wire [HIGH_W-1:0] sum_high = sum_q[BEQ_MSE_W-1:LOW_W];
  (* keep *) wire [FIRST_W:0] first_part = {1'b0, sum_low[FIRST_W-1:0]} + {1'b0, word_sum[FIRST_W-1:0]};
  (* keep *) wire [SECOND_W:0] second_part = {1'b0, sum_low[LOW_W-1:FIRST_W]} + {1'b0, word_sum[LOW_W-1:FIRST_W]};
  (* keep *) wire [SECOND_W:0] second_carried = {1'b0, sum_low[LOW_W-1:FIRST_W]} +
      {1'b0, word_sum[LOW_W-1:FIRST_W]} + 1'b1;
  wire [LOW_W:0] low_wide = {first_part[FIRST_W] ? second_carried : second_part, first_part[FIRST_W-1:0]};
  wire [HIGH_W-1:0] high_next = low_wide[LOW_W] ? sum_high + 1'b1 : sum_high;
  wire saturate = low_wide[LOW_W] & (&sum_high);
  wire [BEQ_MSE_W-1:0] sum_next = saturate ? MSE_MAX : {high_next, low_wide[LOW_W-1:0]};

  // THRESHOLD COMPARE
  // The sum is above the threshold when sum - threshold - 1 is not negative.
  // Its low part gives a carry of -1, 0 or +1 into the upper part, whose
  // three outcomes are compared beside the add. A saturated sum is above
  // every threshold but the largest.
  wire [LOW_W-1:0] threshold_low = mse_threshold[LOW_W-1:0];
  wire [HIGH_W-1:0] threshold_high = mse_threshold[BEQ_MSE_W-1:LOW_W];
  // Only the carry of the low part is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W+1:0] excess_low = {2'b00, sum_low} + {2'b00, word_sum} + {2'b11, ~threshold_low};
  /* verilator lint_on UNUSEDSIGNAL */
  wire high_above = sum_high > threshold_high;
  wire high_equal = sum_high == threshold_high;
  wire high_below_one = {1'b0, sum_high} + 1'b1 == {1'b0, threshold_high};
  reg excess_sign_ok;

  always @(*) begin
    case (excess_low[LOW_W+1:LOW_W])
      2'b01:   excess_sign_ok = high_above | high_equal | high_below_one;
      2'b00:   excess_sign_ok = high_above | high_equal;
      default: excess_sign_ok = high_above;
    endcase
  end

  wire above = excess_sign_ok & ~&mse_threshold;

  always @(posedge gclk) begin
    if (tags_t[TAG_FIRST]) begin
      sum_q <= {BEQ_MSE_W{1'b0}};
    end else if (tags_s[TAG_WINDOW]) begin
      sum_q <= sum_next;
    end
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      mse_q     <= {BEQ_MSE_W{1'b0}};
      windows_q <= {BEQ_WINDOWS_W{1'b0}};
    end else if (mse_load) begin
      mse_q     <= sum_next;
      windows_q <= windows_q + 1'b1;
    end
  end

  // The event is a one-cycle pulse, so it runs on the free clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mse_event <= 1'b0;
    end else begin
      mse_event <= mse_load & above;
    end
  end

  // DISAGREEMENT COUNT, EDGE N+43
  wire [ENTRY_W-1:0] line_last = line_q[LINE_DEPTH*ENTRY_W+:ENTRY_W];
  wire [TAG_W-1:0] tags_l = line_tags_q[LINE_DEPTH*TAG_W+:TAG_W];
  wire [BEQ_PHASE_W-1:0] phase_l = line_last[SAMPLE_DEC_W+:BEQ_PHASE_W];
  wire [SAMPLED-1:0] mismatch;

  generate
    for (group = 0; group < SAMPLED; group = group + 1) begin : g_compare
      wire [  GROUP_W-1:0] pcs_group = pcs_dec[group*GROUP_W+:GROUP_W];
      wire [BEQ_DEC_W-1:0] pcs_lane = pcs_group[phase_l*BEQ_DEC_W+:BEQ_DEC_W];
      assign mismatch[group] = pcs_lane != line_last[group*BEQ_DEC_W+:BEQ_DEC_W];
    end
  endgenerate

  function [MISMATCH_W-1:0] ones;
    input [SAMPLED-1:0] bits;
    integer index;
    begin
      ones = {MISMATCH_W{1'b0}};
      for (index = 0; index < SAMPLED; index = index + 1) begin
        ones = ones + {{(MISMATCH_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  wire carried = pcs_valid & pcs_mlsd;
  reg [MISMATCH_W-1:0] mismatches_c;
  reg [TAG_W-1:0] tags_c;

  always @(posedge gclk) begin
    mismatches_c <= carried ? ones(mismatch) : {MISMATCH_W{1'b0}};
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      tags_c <= {TAG_W{1'b0}};
    end else begin
      tags_c <= tags_l;
    end
  end

  // DISAGREE, EDGE N+44
  reg  [DISAGREE_W-1:0] count_sum_q;
  reg  [DISAGREE_W-1:0] disagree_q;
  wire [DISAGREE_W-1:0] count_base = tags_c[TAG_FIRST] ? {DISAGREE_W{1'b0}} : count_sum_q;
  wire [DISAGREE_W-1:0] count_next = count_base + {{(DISAGREE_W - MISMATCH_W) {1'b0}}, mismatches_c};

  always @(posedge gclk) begin
    if (tags_c[TAG_WINDOW]) begin
      count_sum_q <= count_next;
    end
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      disagree_q <= {DISAGREE_W{1'b0}};
    end else if (tags_c[TAG_WINDOW] & tags_c[TAG_LAST]) begin
      disagree_q <= count_next;
    end
  end

  // SETTLE REFERENCES, EDGE B+1
  // Every coefficient but the main tap is compared in its own format, so L
  // is unsigned and the others are signed.
  wire [NCOEF-1:0] near;
  wire             settle_clear;

  genvar index;
  generate
    for (index = 0; index < NCOEF; index = index + 1) begin : g_settle
      if (index == MAIN_TAP) begin : g_main
        // The main tap only moves with a commit, which restarts the count.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [BEQ_COEF_W-1:0] unused_main = coef[index*BEQ_COEF_W+:BEQ_COEF_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign near[index] = 1'b1;
      end else begin : g_adapted
        localparam [BEQ_COEF_W-1:0] RESET_VALUE = (index == NTAPS) ? BEQ_LEVEL_RESET : {BEQ_COEF_W{1'b0}};
        localparam SIGNED = (index == NTAPS) ? 1'b0 : 1'b1;
        wire [BEQ_COEF_W-1:0] active = coef[index*BEQ_COEF_W+:BEQ_COEF_W];
        reg [BEQ_COEF_W-1:0] reference_q;
        wire [BEQ_COEF_W:0] move = {SIGNED & active[BEQ_COEF_W-1], active} -
            {SIGNED & reference_q[BEQ_COEF_W-1], reference_q};

        assign near[index] = (move == {(BEQ_COEF_W + 1) {1'b0}}) ||
            (move == {{BEQ_COEF_W{1'b0}}, 1'b1}) || (move == {(BEQ_COEF_W + 1) {1'b1}});

        always @(posedge gclk or negedge rst_n) begin
          if (!rst_n) begin
            reference_q <= RESET_VALUE;
          end else if (settle_clear) begin
            reference_q <= active;
          end
        end
      end
    end
  endgenerate

  // SETTLE COUNT AND FLAG, EDGE B+1
  // A commit or coefficient reset wins over a boundary at the same edge.
  reg [BEQ_SETTLE_W-1:0] settle_count_q;
  reg settled_q;
  wire still = &near;
  wire [BEQ_SETTLE_W-1:0] settle_count_next = settle_count_q + {{(BEQ_SETTLE_W - 1) {1'b0}}, ~&settle_count_q};
  wire settle_hold = boundary & ~restart & still;
  wire settle_rise = settle_hold & ~settled_q & (settle_count_next >= settle_sets);

  assign settle_clear = restart | (boundary & ~still);

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= {BEQ_SETTLE_W{1'b0}};
      settled_q      <= 1'b0;
    end else if (settle_clear) begin
      settle_count_q <= {BEQ_SETTLE_W{1'b0}};
      settled_q      <= 1'b0;
    end else if (settle_hold) begin
      settle_count_q <= settle_count_next;
      settled_q      <= settled_q | settle_rise;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_event <= 1'b0;
    end else begin
      settled_event <= settle_rise;
    end
  end

  // GATE ENABLE
  // A window word holds the gate open from its take edge to its DISAGREE
  // edge, counted on the free clock so that the enable reads no state behind
  // the gate, and a boundary or restart opens it for its settle edge.
  reg [FLIGHT_W-1:0] flight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= {FLIGHT_W{1'b0}};
    end else if (take_window) begin
      flight_q <= FLIGHT_LOAD;
    end else if (flight_q != {FLIGHT_W{1'b0}}) begin
      flight_q <= flight_q - 1'b1;
    end
  end

  assign gate_enable = take_window | (flight_q != {FLIGHT_W{1'b0}}) | boundary | restart;

  // RESULTS
  assign mse = mse_q;
  assign disagree = {{(BEQ_MSE_W - DISAGREE_W) {1'b0}}, disagree_q};
  assign windows = windows_q;
  assign settled = settled_q;

endmodule
