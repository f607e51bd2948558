// Sign-error LMS adaptation of the coefficient set on the sampled lanes, with the active set.
module beq_adapt #(
    parameter integer LANES    = 112,
    parameter integer FFE_POST = 5,
    parameter integer NTAPS    = FFE_POST + 3,
    parameter integer NCOEF    = NTAPS + 2
) (
    clk,
    rst_n,
    test_en,
    adc_data,
    adc_valid,
    adapt_freeze,
    adapt_enable,
    u_log2,
    mu_fast,
    mu_slow,
    fast_sets,
    gear_restart,
    mask,
    mask_next,
    limit_lower,
    limit_upper,
    next_lower,
    next_upper,
    commit,
    load,
    load_value,
    coef_reset,
    dfe_dec,
    dfe_esign,
    dfe_valid,
    dfe_phase,
    dfe_prior,
    coef,
    clamp,
    boundary,
    restart,
    adapting,
    slow_gear,
    gate_enable
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COEFS_W = BEQ_COEF_W * NCOEF;

  input wire clk;
  input wire rst_n;
  input wire test_en;

  // ADC word at edge n
  input wire [BEQ_ADC_W*LANES-1:0] adc_data;
  input wire adc_valid;
  input wire adapt_freeze;

  // control from the registers
  input wire adapt_enable;
  input wire [BEQ_U_LOG2_W-1:0] u_log2;
  input wire [BEQ_MU_W-1:0] mu_fast;
  input wire [BEQ_MU_W-1:0] mu_slow;
  input wire [BEQ_FAST_W-1:0] fast_sets;
  input wire gear_restart;

  // The main tap is never adapted, so its mask bit and limits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NCOEF-1:0] mask;
  input wire [NCOEF-1:0] mask_next;  // the mask after this edge; only h1's bit is read
  input wire [COEFS_W-1:0] limit_lower;  // limits in force
  input wire [COEFS_W-1:0] limit_upper;
  input wire [COEFS_W-1:0] next_lower;  // in force after a commit at this edge
  input wire [COEFS_W-1:0] next_upper;
  /* verilator lint_on UNUSEDSIGNAL */

  // software loads
  input wire commit;  // commit or coefficient reset at this edge
  input wire [NCOEF-1:0] load;
  input wire [COEFS_W-1:0] load_value;
  input wire coef_reset;

  // DFE port, edge n+9
  input wire [BEQ_DEC_W*LANES-1:0] dfe_dec;
  input wire [LANES-1:0] dfe_esign;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire dfe_valid;  // read by the bound checker alone
  input wire [BEQ_PHASE_W-1:0] dfe_phase;  // read by the bound checker alone
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BEQ_DEC_W-1:0] dfe_prior;

  // active set and events
  output wire [COEFS_W-1:0] coef;
  output reg [NCOEF-1:0] clamp;
  output reg boundary;
  output reg restart;

  // status
  output wire adapting;
  output wire slow_gear;
  output wire gate_enable;

  localparam integer GROUPS = LANES / BEQ_SAMPLE_STRIDE;  // sampled lanes a word
  localparam integer MAIN = BEQ_FFE_PRE;
  localparam integer COEF_L = NTAPS;
  localparam integer COEF_H1 = NTAPS + 1;
  localparam integer X_W = BEQ_ADC_W;
  localparam integer COEF_C1 = BEQ_FFE_PRE + 1;  // tap c(+1)
  localparam integer UPPER_FLAGS = 2;  // room negative, zero
  localparam integer LOWER_FLAGS = 3;  // room negative, zero, one
  localparam integer SEGMENTS = 4;  // fraction segments with carries pending between them
  localparam integer SEGMENT_W = BEQ_ADAPT_FRAC / SEGMENTS;  // the top one takes the rest
  localparam integer DEC_SUM_W = BEQ_DEC_W + $clog2(GROUPS + 1);
  localparam integer STEP_FULL_W = BEQ_RESID_GRAD_W + BEQ_ADAPT_FRAC;  // the widest step, that of c(+1)
  localparam integer SET_W = (1 << BEQ_U_LOG2_W) - 1;  // set counter, below the largest U
  localparam integer WINDOW_LANES = FFE_POST + LANES + BEQ_FFE_PRE;
  localparam integer ENTRIES = NTAPS - 1;  // adapted taps, the main tap left out
  localparam integer ROW_W = GROUPS * ENTRIES * X_W;  // samples of the sampled lanes
  localparam integer STAGE_W = ROW_W + BEQ_PHASE_W + BEQ_LEVEL_W;  // samples, phase and L of the word
  localparam integer LINE_STAGES = BEQ_LAT_DFE;  // samples registered at edges n to n+8
  localparam integer FLAGS = BEQ_LAT_UPDATE;  // adaptation flags at edges n to n+10
  localparam integer LAST_GROUP = GROUPS - 1;
  localparam [BEQ_ADAPT_FRAC-1:0] FRAC_ZERO = {BEQ_ADAPT_FRAC{1'b0}};
  localparam [BEQ_PHASE_W-1:0] TAIL_PHASES = FFE_POST[BEQ_PHASE_W-1:0];  // first sampled lanes that reach the tail
  localparam integer LAST_LANE = BEQ_SAMPLE_STRIDE - 1;
  localparam integer OFFSET = 3 * GROUPS;  // the sum of 2d-3 over the groups is 2 sum(d) - 3 GROUPS
  localparam [BEQ_PHASE_W-1:0] PHASE_LAST = LAST_LANE[BEQ_PHASE_W-1:0];
  localparam [BEQ_PHASE_W-1:0] PHASE_NEXT_TO_LAST = PHASE_LAST - 1'b1;
  localparam [BEQ_GRAD_W-1:0] LEVEL_OFFSET = OFFSET[BEQ_GRAD_W-1:0];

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

  // RESET SET
  function [BEQ_COEF_W-1:0] reset_value(input integer index);
    begin
      if (index == MAIN) begin
        reset_value = BEQ_MAIN_RESET;
      end else if (index == COEF_L) begin
        reset_value = BEQ_LEVEL_RESET;
      end else begin
        reset_value = {BEQ_COEF_W{1'b0}};
      end
    end
  endfunction

  // ADAPTATION FLAGS
  // Flag k is registered at edge n+k for word n. They run on the free clock,
  // so the gate enable depends on no state behind the gate.
  wire word_now;
  reg [FLAGS-1:0] flag_q;

  assign word_now = adc_valid & adapt_enable & ~adapt_freeze;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q <= {FLAGS{1'b0}};
    end else begin
      flag_q <= {flag_q[FLAGS-2:0], word_now};
    end
  end

  wire update = flag_q[FLAGS-1];

  // CLOCK GATE
  wire gclk;

  assign gate_enable = word_now | (|flag_q) | commit;

  blt_clock_gate u_gate (
      .clk    (clk),
      .enable (gate_enable),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // VALID-WORD PHASE
  reg  [BEQ_PHASE_W-1:0] phase_q;
  wire [BEQ_PHASE_W-1:0] phase_next;

  assign phase_next = phase_q + {{(BEQ_PHASE_W - 1) {1'b0}}, adc_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {BEQ_PHASE_W{1'b0}};
    end else begin
      phase_q <= phase_next;
    end
  end

  // PREVIOUS WORD TAIL
  // The post-cursor samples of the first sampled lane reach into the
  // previous word, which is sampled before the next word's adaptation is
  // known, so this register runs outside the gate. It loads only when the
  // next word's phase puts that lane within reach of the tail.
  localparam integer TAIL_W = FFE_POST * X_W;

  reg [TAIL_W-1:0] tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {TAIL_W{1'b0}};
    end else if (phase_next < TAIL_PHASES) begin
      tail_q <= adc_valid ? adc_data[BEQ_ADC_W*LANES-1-:TAIL_W] : {TAIL_W{1'b0}};
    end
  end

  // SAMPLED-LANE SAMPLES, EDGE N
  // Entry t of group i is x(k+2-t) for the sampled lane k and the adapted
  // tap t, taken from the window of previous tail, this word and the first
  // two lanes of the next word. The next word's lanes are patched in one
  // edge later.
  function integer entry_of(input integer index);
    begin
      entry_of = (index < MAIN) ? index : index - 1;
    end
  endfunction

  wire [WINDOW_LANES*X_W-1:0] window;
  wire [           ROW_W-1:0] row_select;

  assign window = {{(BEQ_FFE_PRE * X_W) {1'b0}}, adc_data, tail_q};

  genvar group;
  genvar tap;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_row_group
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_row_tap
        if (tap != MAIN) begin : g_adapted
          localparam integer FIRST = BEQ_SAMPLE_STRIDE * group + BEQ_FFE_PRE - tap + FFE_POST;
          localparam integer ENTRY = group * ENTRIES + entry_of(tap);
          wire [BEQ_SAMPLE_STRIDE*X_W-1:0] candidates = window[FIRST*X_W+:BEQ_SAMPLE_STRIDE*X_W];
          assign row_select[ENTRY*X_W+:X_W] = candidates[phase_q*X_W+:X_W];
        end
      end
    end
  endgenerate

  // SAMPLE DELAY, EDGES N TO N+8
  // Stage s holds word n after edge n+s with its phase and L. At edge n+1 the
  // last group takes lanes 0 and 1 of the next word for x(k+1) and x(k+2)
  // at phases 14 and 15, zero where the next word is invalid.
  localparam integer PATCH_BASE = LAST_GROUP * ENTRIES * X_W;

  wire [        BEQ_LEVEL_W-1:0] word_level = coef[BEQ_COEF_W*COEF_L+:BEQ_LEVEL_W];  // L of word n
  reg  [LINE_STAGES*STAGE_W-1:0] stage_q;
  wire [            STAGE_W-1:0] first_stage = stage_q[STAGE_W-1:0];
  wire [            STAGE_W-1:0] patched;
  wire [        BEQ_PHASE_W-1:0] first_phase = first_stage[ROW_W+:BEQ_PHASE_W];
  wire [                X_W-1:0] next_lane0 = adc_valid ? adc_data[0+:X_W] : {X_W{1'b0}};
  wire [                X_W-1:0] next_lane1 = adc_valid ? adc_data[X_W+:X_W] : {X_W{1'b0}};
  wire                           at_phase15 = (first_phase == PHASE_LAST);
  wire                           at_phase14 = (first_phase == PHASE_NEXT_TO_LAST);

  generate
    if (LAST_GROUP > 0) begin : g_patch_rest
      assign patched[PATCH_BASE-1:0] = first_stage[PATCH_BASE-1:0];
    end
  endgenerate

  assign patched[PATCH_BASE+:X_W] = at_phase15 ? next_lane1 : at_phase14 ? next_lane0 : first_stage[PATCH_BASE+:X_W];
  assign patched[PATCH_BASE+X_W+:X_W] = at_phase15 ? next_lane0 : first_stage[PATCH_BASE+X_W+:X_W];
  assign patched[STAGE_W-1:PATCH_BASE+2*X_W] = first_stage[STAGE_W-1:PATCH_BASE+2*X_W];

  always @(posedge gclk) begin
    stage_q <= {stage_q[(LINE_STAGES-1)*STAGE_W-1:STAGE_W], patched, word_level, phase_q, row_select};
  end

  // LAST STAGE, EDGE N+9
  // The stage takes the phase one-hot and, for every adapted tap, the
  // negated sum of its samples. A tap's update sum is then
  // 2 * sum(x where the error is negative) - sum(x), so the error signs of
  // the next cycle only mask the samples.
  wire [STAGE_W-1:0] line_end = stage_q[(LINE_STAGES-1)*STAGE_W+:STAGE_W];
  wire [ROW_W-1:0] line_row = line_end[ROW_W-1:0];
  wire [BEQ_PHASE_W-1:0] line_phase = line_end[ROW_W+:BEQ_PHASE_W];
  wire [BEQ_GRAD_W*ENTRIES-1:0] line_sums;

  function [BEQ_GRAD_W-1:0] negated_sum(input [GROUPS*X_W-1:0] samples);
    integer index;
    begin
      negated_sum = {BEQ_GRAD_W{1'b0}};
      for (index = 0; index < GROUPS; index = index + 1) begin
        negated_sum = negated_sum - {{(BEQ_GRAD_W - X_W) {samples[index*X_W+X_W-1]}}, samples[index*X_W+:X_W]};
      end
    end
  endfunction

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_line_sum
      wire [GROUPS*X_W-1:0] samples;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_member
        assign samples[group*X_W+:X_W] = line_row[(group*ENTRIES+entry)*X_W+:X_W];
      end
      assign line_sums[entry*BEQ_GRAD_W+:BEQ_GRAD_W] = negated_sum(samples);
    end
  endgenerate

  reg [ROW_W-1:0] row_q;
  reg [BEQ_SAMPLE_STRIDE-1:0] phase_hot_q;
  reg [BEQ_GRAD_W*ENTRIES-1:0] sums_q;
  // Residuals of c(+1), r = 8x(k-1) - L*a1, for each of the four previous
  // levels of each sampled lane, so that the DFE's decision only picks one.
  localparam integer C1_ENTRY = COEF_C1 - 1;  // c(+1)'s entry in the row, after the main tap
  localparam integer LEVELS = 4;

  wire [BEQ_RESID_W-1:0] level_one = {{(BEQ_RESID_W - BEQ_LEVEL_W) {1'b0}}, line_end[ROW_W+BEQ_PHASE_W+:BEQ_LEVEL_W]};
  wire [BEQ_RESID_W-1:0] level_three = level_one + (level_one << 1);
  wire [GROUPS*LEVELS*BEQ_RESID_W-1:0] residual_rows;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_residual_row
      wire [X_W-1:0] sample = line_row[(group*ENTRIES+C1_ENTRY)*X_W+:X_W];
      wire [BEQ_RESID_W-1:0] scaled = {{(BEQ_RESID_W - X_W - 3) {sample[X_W-1]}}, sample, 3'b000};
      assign residual_rows[group*LEVELS*BEQ_RESID_W+:LEVELS*BEQ_RESID_W] = {
        scaled - level_three, scaled - level_one, scaled + level_one, scaled + level_three
      };
    end
  endgenerate

  reg [GROUPS*LEVELS*BEQ_RESID_W-1:0] residual_rows_q;

  always @(posedge gclk) begin
    row_q           <= line_row;
    residual_rows_q <= residual_rows;
    phase_hot_q     <= {{(BEQ_SAMPLE_STRIDE - 1) {1'b0}}, 1'b1} << line_phase;
    sums_q          <= line_sums;
  end

  // DFE PORT SELECT, EDGE N+10
  // Lane -1 of the word is the DFE's previous decision for lane 0. The
  // phase is the one carried with the samples, equal to the DFE's.
  wire [BEQ_DEC_W*(LANES+1)-1:0] decisions = {dfe_dec, dfe_prior};
  wire [GROUPS-1:0] error_sign;
  // Copies of the error signs and previous levels of their own for the
  // residual of c(+1), which is the deepest sum, so that the other taps'
  // loads stay off its path.
  (* dont_touch *) wire [GROUPS-1:0] residual_sign;
  (* dont_touch *) wire [BEQ_DEC_W*GROUPS-1:0] residual_levels;
  wire [BEQ_DEC_W*GROUPS-1:0] current_dec;
  wire [BEQ_DEC_W*GROUPS-1:0] previous_dec;

  function select_bit(input [BEQ_SAMPLE_STRIDE-1:0] lanes, input [BEQ_SAMPLE_STRIDE-1:0] hot);
    begin
      select_bit = |(lanes & hot);
    end
  endfunction

  function [BEQ_DEC_W-1:0] select_dec(input [BEQ_DEC_W*BEQ_SAMPLE_STRIDE-1:0] lanes, input [BEQ_SAMPLE_STRIDE-1:0] hot);
    integer lane;
    begin
      select_dec = {BEQ_DEC_W{1'b0}};
      for (lane = 0; lane < BEQ_SAMPLE_STRIDE; lane = lane + 1) begin
        select_dec = select_dec | (lanes[lane*BEQ_DEC_W+:BEQ_DEC_W] & {BEQ_DEC_W{hot[lane]}});
      end
    end
  endfunction

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_dfe_group
      localparam integer LANE0 = BEQ_SAMPLE_STRIDE * group;
      localparam integer GROUP_DEC_W = BEQ_DEC_W * BEQ_SAMPLE_STRIDE;
      wire [BEQ_DEC_W*(BEQ_SAMPLE_STRIDE+1)-1:0] group_dec =
          decisions[BEQ_DEC_W*LANE0+:BEQ_DEC_W*(BEQ_SAMPLE_STRIDE+1)];
      assign error_sign[group] = select_bit(dfe_esign[LANE0+:BEQ_SAMPLE_STRIDE], phase_hot_q);
      assign residual_sign[group] = select_bit(dfe_esign[LANE0+:BEQ_SAMPLE_STRIDE], phase_hot_q);
      assign residual_levels[BEQ_DEC_W*group+:BEQ_DEC_W] = select_dec(group_dec[0+:GROUP_DEC_W], phase_hot_q);
      assign current_dec[BEQ_DEC_W*group+:BEQ_DEC_W] = select_dec(group_dec[BEQ_DEC_W+:GROUP_DEC_W], phase_hot_q);
      assign previous_dec[BEQ_DEC_W*group+:BEQ_DEC_W] = select_dec(group_dec[0+:GROUP_DEC_W], phase_hot_q);
    end
  endgenerate

  // UPDATE SUMS, EDGE N+10
  // The level terms se*a take the complement of the level index where the
  // error is negative, because 2(3-d)-3 = -(2d-3).
  function [BEQ_GRAD_W-1:0] tap_sum(input [GROUPS*X_W-1:0] samples, input [GROUPS-1:0] negative,
                                    input [BEQ_GRAD_W-1:0] base);
    integer index;
    reg [BEQ_GRAD_W-1:0] masked;
    begin
      masked = {BEQ_GRAD_W{1'b0}};
      for (index = 0; index < GROUPS; index = index + 1) begin
        masked = masked + ({{(BEQ_GRAD_W - X_W) {samples[index*X_W+X_W-1]}}, samples[index*X_W+:X_W]} &
                           {BEQ_GRAD_W{negative[index]}});
      end
      tap_sum = {masked[BEQ_GRAD_W-2:0], 1'b0} + base;
    end
  endfunction

  function [BEQ_GRAD_W-1:0] level_sum(input [BEQ_DEC_W*GROUPS-1:0] levels, input [GROUPS-1:0] negative);
    integer index;
    reg [DEC_SUM_W-1:0] total;
    begin
      total = {DEC_SUM_W{1'b0}};
      for (index = 0; index < GROUPS; index = index + 1) begin
        total = total + {{(DEC_SUM_W - BEQ_DEC_W) {1'b0}},
                         levels[index*BEQ_DEC_W+:BEQ_DEC_W] ^ {BEQ_DEC_W{negative[index]}}};
      end
      level_sum = {{(BEQ_GRAD_W - DEC_SUM_W - 1) {1'b0}}, total, 1'b0} - LEVEL_OFFSET;
    end
  endfunction

  // STEP
  // (u * 2^F) >>> (mu + G), the constant part of the shift first.
  function [STEP_FULL_W-1:0] step_of(input [BEQ_RESID_GRAD_W-1:0] sum, input integer shift, input [BEQ_MU_W-1:0] mu);
    reg signed [STEP_FULL_W-1:0] scaled;
    begin
      scaled  = $signed({sum, FRAC_ZERO}) >>> shift;
      step_of = scaled >>> mu;
    end
  endfunction

  // Sum of -se*r over the sampled lanes, r picked by the previous level
  // index: r where the error is negative, else -r as its complement plus one.
  function [BEQ_RESID_GRAD_W-1:0] residual_sum(input [GROUPS*4*BEQ_RESID_W-1:0] rows,
                                               input [BEQ_DEC_W*GROUPS-1:0] levels, input [GROUPS-1:0] negative);
    integer index;
    integer level;
    reg [BEQ_RESID_W-1:0] term;
    begin
      residual_sum = {BEQ_RESID_GRAD_W{1'b0}};
      for (index = 0; index < GROUPS; index = index + 1) begin
        level = {{(32 - BEQ_DEC_W) {1'b0}}, levels[index*BEQ_DEC_W+:BEQ_DEC_W]};
        term = rows[(index*4+level)*BEQ_RESID_W+:BEQ_RESID_W] ^ {BEQ_RESID_W{~negative[index]}};
        residual_sum = residual_sum + {{(BEQ_RESID_GRAD_W - BEQ_RESID_W) {term[BEQ_RESID_W-1]}}, term} +
            {{(BEQ_RESID_GRAD_W - 1) {1'b0}}, ~negative[index]};
      end
    end
  endfunction

  // SET COUNTER
  reg  [SET_W-1:0] set_count_q;
  wire [  SET_W:0] set_count_plus;
  wire [  SET_W:0] set_size;
  wire             boundary_now;

  assign set_count_plus = {1'b0, set_count_q} + 1'b1;
  assign set_size = {{SET_W{1'b0}}, 1'b1} << u_log2;
  assign boundary_now = update & (set_count_plus >= set_size);

  // GEAR, EDGE N+10
  // The step of the next update is chosen from the fast-set count and the
  // gear fields as they stand before this edge, so it comes from flops only.
  // A restart, gated or not, is held in restart_gear_q and reads as a zero
  // count until the next gated edge folds it in. FAST_SETS changes only with
  // a restart, so slow_q stays valid against it.
  reg  [BEQ_FAST_W-1:0] fast_count_q;
  reg                   slow_q;
  reg                   restart_gear_q;
  wire                  restart_now;
  wire [BEQ_FAST_W-1:0] fast_count;
  wire [BEQ_FAST_W-1:0] fast_count_up;
  wire                  fast_below;
  wire                  fast_below_up;
  wire                  fast_step;
  wire                  fast_after;
  wire [  BEQ_MU_W-1:0] mu_next;

  assign restart_now = coef_reset | gear_restart;
  assign fast_count = restart_gear_q ? {BEQ_FAST_W{1'b0}} : fast_count_q;
  assign fast_count_up = fast_count + 1'b1;
  assign fast_below = (fast_count < fast_sets);
  assign fast_below_up = (fast_count_up < fast_sets);
  assign fast_step = boundary_now & fast_below;
  assign fast_after = restart_now ? (fast_sets != {BEQ_FAST_W{1'b0}}) : fast_step ? fast_below_up : fast_below;
  assign mu_next = fast_below ? mu_fast : mu_slow;
  assign slow_gear = restart_gear_q ? (fast_sets == {BEQ_FAST_W{1'b0}}) : slow_q;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      set_count_q  <= {SET_W{1'b0}};
      fast_count_q <= {BEQ_FAST_W{1'b0}};
      slow_q       <= 1'b0;
    end else begin
      if (coef_reset || boundary_now) begin
        set_count_q <= {SET_W{1'b0}};
      end else if (update) begin
        set_count_q <= set_count_plus[SET_W-1:0];
      end

      fast_count_q <= fast_step ? fast_count_up : fast_count;
      slow_q       <= ~fast_after;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_gear_q <= 1'b1;
    end else if (restart_now) begin
      restart_gear_q <= 1'b1;
    end else if (gate_enable) begin
      restart_gear_q <= 1'b0;
    end
  end

  // LIMIT COMPARES
  // Room between a limit and the whole part of the sum before the carry out
  // of the fraction. The limit less the step comes from flops and the
  // integrator is taken from it beside the sum. The sum with that carry c is
  // above the limit where room - c < 0, and below it where room - c > 0.
  function exceeds(input [UPPER_FLAGS-1:0] place, input carry);
    begin
      exceeds = place[0] | (place[1] & carry);
    end
  endfunction

  function falls_short(input [LOWER_FLAGS-1:0] place, input carry);
    begin
      falls_short = ~place[0] & ~place[1] & ~(place[2] & carry);
    end
  endfunction

  // Clamp of a value of the new set to the limits in force after a commit,
  // upper limit first: bit 0 of the result says it was clamped.
  function [BEQ_COEF_W:0] commit_clamp(input [BEQ_COEF_W:0] value, input [BEQ_COEF_W:0] lower,
                                       input [BEQ_COEF_W:0] upper);
    reg above;
    reg below;
    begin
      above = $signed(value) > $signed(upper);
      below = above ? ($signed(upper) < $signed(lower)) : ($signed(value) < $signed(lower));
      commit_clamp = {
        below ? lower[BEQ_COEF_W-1:0] : above ? upper[BEQ_COEF_W-1:0] : value[BEQ_COEF_W-1:0], above | below
      };
    end
  endfunction

  // Whole part of c(+1)'s step on the 12 bits of the others, saturated.
  function [BEQ_COEF_W+1:0] saturate(input [BEQ_RESID_GRAD_W-1:0] whole);
    reg fits;
    begin
      fits = (&whole[BEQ_RESID_GRAD_W-1:BEQ_COEF_W+1]) | ~(|whole[BEQ_RESID_GRAD_W-1:BEQ_COEF_W+1]);
      saturate = fits ? whole[BEQ_COEF_W+1:0] : {whole[BEQ_RESID_GRAD_W-1], {(BEQ_COEF_W + 1) {~whole[BEQ_RESID_GRAD_W-1]}}};
    end
  endfunction

  // COEFFICIENTS
  // The step is registered at n+10 and the integrator at n+11. At a commit
  // edge the new set is clamped to the limits that the edge loads. Those
  // compares run beside the update's add: on the sum, on both limits in
  // force (what an update clamp leaves) and on the value that a load, a
  // masked boundary or a held coefficient gives.
  genvar index;
  genvar segment;

  wire [NCOEF-1:0] clamp_now;

  generate
    for (index = 0; index < NCOEF; index = index + 1) begin : g_coef
      localparam [BEQ_COEF_W-1:0] RESET_VALUE = reset_value(index);

      reg  [BEQ_COEF_W-1:0] active_q;
      wire [BEQ_COEF_W-1:0] value = load_value[BEQ_COEF_W*index+:BEQ_COEF_W];

      if (index == MAIN) begin : g_main
        always @(posedge gclk or negedge rst_n) begin
          if (!rst_n) begin
            active_q <= RESET_VALUE;
          end else if (load[index]) begin
            active_q <= value;
          end
        end

        assign clamp_now[index] = 1'b0;
      end else begin : g_adapted
        localparam [0:0] IS_SIGNED = (index != COEF_L);
        localparam integer WW = BEQ_COEF_W + 2;  // whole part of integrator plus step
        localparam integer DW = WW + 1;  // limit less that whole part
        localparam integer PAD = WW - BEQ_COEF_W;
        localparam integer SHIFT = (index == COEF_L || index == COEF_H1) ? 0 : BEQ_TAP_GRAD_SHIFT;

        // step, edge n+10
        // c(+1) forms its step on the residual and on x(k-1) both, and the
        // update takes one by h1's mask bit as it stands after the step's
        // edge, which is the bit seen at the update edge.
        localparam integer GRAD_BITS = (index == COEF_C1) ? BEQ_RESID_GRAD_W : BEQ_GRAD_W;
        localparam integer STEP_BITS = GRAD_BITS + BEQ_ADAPT_FRAC;

        wire [BEQ_GRAD_W-1:0] gradient;
        reg [STEP_BITS-1:0] step_q;
        wire [BEQ_ADAPT_FRAC-1:0] step_low;  // fraction part of the step
        wire [GRAD_BITS-1:0] step_top;  // whole part of the step
        wire [GRAD_BITS-1:0] plain_top;  // c(+1): whole part of the step on x(k-1)
        wire take_plain;  // c(+1): h1 is held, the step on x(k-1) counts

        if (index == COEF_L) begin : g_level
          assign gradient = level_sum(current_dec, error_sign);
        end else if (index == COEF_H1) begin : g_h1
          assign gradient = level_sum(previous_dec, error_sign);
        end else begin : g_tap
          localparam integer ENTRY = entry_of(index);
          wire [GROUPS*X_W-1:0] samples;
          for (group = 0; group < GROUPS; group = group + 1) begin : g_member
            assign samples[group*X_W+:X_W] = row_q[(group*ENTRIES+ENTRY)*X_W+:X_W];
          end
          assign gradient = tap_sum(samples, error_sign, sums_q[ENTRY*BEQ_GRAD_W+:BEQ_GRAD_W]);
        end

        if (index == COEF_C1) begin : g_residual
          wire signed [BEQ_RESID_GRAD_W-1:0] plain_wide = {
            {(BEQ_RESID_GRAD_W - BEQ_GRAD_W) {gradient[BEQ_GRAD_W-1]}}, gradient
          };
          wire signed [BEQ_RESID_GRAD_W-1:0] residual = residual_sum(residual_rows_q, residual_levels, residual_sign);
          wire signed [STEP_BITS-1:0] plain_now = step_of(plain_wide, BEQ_TAP_GRAD_SHIFT, mu_next);
          wire signed [STEP_BITS-1:0] residual_now = step_of(residual, BEQ_TAP_GRAD_SHIFT, mu_next);
          reg [STEP_BITS-1:0] plain_q;
          reg residual_q;  // h1 adapts at the update edge
          (* keep *) reg residual_whole_q;  // copy of residual_q for the whole part

          always @(posedge gclk) begin
            step_q           <= residual_now;
            residual_q       <= ~mask_next[COEF_H1];
            residual_whole_q <= ~mask_next[COEF_H1];
            plain_q          <= plain_now;
          end

          assign step_low   = residual_q ? step_q[BEQ_ADAPT_FRAC-1:0] : plain_q[BEQ_ADAPT_FRAC-1:0];
          assign step_top   = step_q[STEP_BITS-1:BEQ_ADAPT_FRAC];
          assign plain_top  = plain_q[STEP_BITS-1:BEQ_ADAPT_FRAC];
          assign take_plain = ~residual_whole_q;
        end else begin : g_single
          // The bits above the step's own width repeat its sign.
          /* verilator lint_off UNUSEDSIGNAL */
          wire [STEP_FULL_W-1:0] step_full = step_of(
              {{(BEQ_RESID_GRAD_W - BEQ_GRAD_W) {gradient[BEQ_GRAD_W-1]}}, gradient}, SHIFT, mu_next
          );
          /* verilator lint_on UNUSEDSIGNAL */
          wire [STEP_BITS-1:0] step_now = step_full[STEP_BITS-1:0];

          always @(posedge gclk) begin
            step_q <= step_now;
          end

          assign step_low   = step_q[BEQ_ADAPT_FRAC-1:0];
          assign step_top   = step_q[STEP_BITS-1:BEQ_ADAPT_FRAC];
          assign plain_top  = step_q[STEP_BITS-1:BEQ_ADAPT_FRAC];
          assign take_plain = 1'b0;
        end

        // update, edge n+11
        // The integrator keeps carries pending for the next update: the one
        // out of the fraction into the whole part, and one into each segment
        // of the fraction above the lowest. Its value is (whole + whole
        // carry) * 2^F plus every segment with its pending carry at its
        // place. No segment plus its pending carry reaches the segment's
        // span, so the whole part is exact. The carry out of the fraction is
        // then a short chain over the segments, and the limit compares take
        // the whole part's sum before that carry.
        //
        // A clamp, load or commit clamp does not rewrite the sum registers.
        // It sets the override, which stands for a whole value with a
        // fraction of zeros or ones and no pending carries, and the next
        // update reads through it. The late clamp decisions then drive only
        // the override and the active register.
        reg [WW-1:0] whole_q;
        reg whole_carry_q;
        reg [BEQ_ADAPT_FRAC-1:0] fraction_q;
        reg [SEGMENTS-1:0] segment_carry_q;  // bit 0 unused, the lowest segment has none
        reg override_q;
        (* keep *) reg override_fraction_q;  // copy of override_q for the fraction side
        reg [BEQ_COEF_W-1:0] override_whole_q;
        reg override_ones_q;

        wire integ_whole_carry = whole_carry_q & ~override_q;
        wire [BEQ_ADAPT_FRAC-1:0] integ_fraction = override_fraction_q ? {BEQ_ADAPT_FRAC{override_ones_q}} : fraction_q;
        wire [SEGMENTS-1:0] integ_segment_carry = segment_carry_q & {SEGMENTS{~override_fraction_q}};

        wire [WW-1:0] step_whole;
        wire [WW-1:0] plain_whole;

        if (GRAD_BITS > WW) begin : g_step_narrow
          // A step of c(+1) whose whole part lies beyond 12 bits clamps at
          // any limit, so it is saturated there, from flops, and the sum
          // stays 12 bits wide.
          assign step_whole  = saturate(step_top);
          assign plain_whole = saturate(plain_top);
        end else begin : g_step_wide
          /* verilator lint_off UNUSEDSIGNAL */
          wire [GRAD_BITS-1:0] unused_plain = plain_top;
          /* verilator lint_on UNUSEDSIGNAL */
          assign step_whole  = {{(WW - GRAD_BITS) {step_top[GRAD_BITS-1]}}, step_top};
          assign plain_whole = step_whole;
        end

        wire [BEQ_COEF_W-1:0] lower_field = limit_lower[BEQ_COEF_W*index+:BEQ_COEF_W];
        wire [BEQ_COEF_W-1:0] upper_field = limit_upper[BEQ_COEF_W*index+:BEQ_COEF_W];
        wire [BEQ_COEF_W-1:0] lower_next_field = next_lower[BEQ_COEF_W*index+:BEQ_COEF_W];
        wire [BEQ_COEF_W-1:0] upper_next_field = next_upper[BEQ_COEF_W*index+:BEQ_COEF_W];
        wire [WW-1:0] lower = {{PAD{IS_SIGNED & lower_field[BEQ_COEF_W-1]}}, lower_field};
        wire [WW-1:0] upper = {{PAD{IS_SIGNED & upper_field[BEQ_COEF_W-1]}}, upper_field};
        wire [WW-1:0] lower_next = {{PAD{IS_SIGNED & lower_next_field[BEQ_COEF_W-1]}}, lower_next_field};
        wire [WW-1:0] upper_next = {{PAD{IS_SIGNED & upper_next_field[BEQ_COEF_W-1]}}, upper_next_field};
        wire [WW-1:0] integ_whole = override_q ? {{PAD{IS_SIGNED & override_whole_q[BEQ_COEF_W-1]}}, override_whole_q} :
            whole_q;

        // Segment i generates a carry or passes one on where it is all ones.
        // A segment that passes the carry into it on becomes zero.
        wire [SEGMENTS:0] chain;
        wire [SEGMENTS-1:0] segment_carry;
        wire [BEQ_ADAPT_FRAC-1:0] fraction;

        assign chain[0] = 1'b0;

        for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin : g_segment
          localparam integer LOW = segment * SEGMENT_W;
          localparam integer WIDTH = (segment == SEGMENTS - 1) ? BEQ_ADAPT_FRAC - LOW : SEGMENT_W;
          wire [WIDTH:0] part = {1'b0, integ_fraction[LOW+:WIDTH]} + {1'b0, step_low[LOW+:WIDTH]} +
              {{WIDTH{1'b0}}, integ_segment_carry[segment] & (segment != 0)};
          wire ones = &part[WIDTH-1:0];
          wire pass = ones & chain[segment];
          assign chain[segment+1] = part[WIDTH] | pass;
          assign fraction[LOW+:WIDTH] = pass ? {WIDTH{1'b0}} : part[WIDTH-1:0];
          assign segment_carry[segment] = chain[segment] & ~ones;
        end

        // The whole part's sum and its place against each limit are kept as
        // nets, so that synthesis cannot fold the late carry out of the
        // fraction into their carry chains. The carry then takes one gate to
        // each decision and one select to the sum.
        wire carry = chain[SEGMENTS];
        wire [WW-1:0] whole_base;
        (* keep *) wire [BEQ_COEF_W-1:0] whole_plus = whole_base[BEQ_COEF_W-1:0] + 1'b1;
        wire [BEQ_COEF_W-1:0] sum_whole = carry ? whole_plus : whole_base[BEQ_COEF_W-1:0];
        wire [BEQ_COEF_W-1:0] held_whole = integ_whole[BEQ_COEF_W-1:0] + {{(BEQ_COEF_W - 1) {1'b0}}, integ_whole_carry};

        wire [DW-1:0] upper_less_step;
        wire [DW-1:0] lower_less_step;
        wire [DW-1:0] upper_next_less_step;
        wire [DW-1:0] lower_next_less_step;

        // c(+1) forms these for both of its steps, from flops, and the
        // select follows them.
        if (index == COEF_C1) begin : g_two_steps
          (* keep *) wire [WW-1:0] base_residual = integ_whole + step_whole + {{(WW - 1) {1'b0}}, integ_whole_carry};
          (* keep *) wire [WW-1:0] base_plain = integ_whole + plain_whole + {{(WW - 1) {1'b0}}, integ_whole_carry};
          (* keep *) wire [4*DW-1:0] less_residual = {
            {upper[WW-1], upper} - {step_whole[WW-1], step_whole},
            {lower[WW-1], lower} - {step_whole[WW-1], step_whole},
            {upper_next[WW-1], upper_next} - {step_whole[WW-1], step_whole},
            {lower_next[WW-1], lower_next} - {step_whole[WW-1], step_whole}
          };
          (* keep *) wire [4*DW-1:0] less_plain = {
            {upper[WW-1], upper} - {plain_whole[WW-1], plain_whole},
            {lower[WW-1], lower} - {plain_whole[WW-1], plain_whole},
            {upper_next[WW-1], upper_next} - {plain_whole[WW-1], plain_whole},
            {lower_next[WW-1], lower_next} - {plain_whole[WW-1], plain_whole}
          };
          wire [4*DW-1:0] less = take_plain ? less_plain : less_residual;

          assign whole_base = take_plain ? base_plain : base_residual;
          assign {upper_less_step, lower_less_step, upper_next_less_step, lower_next_less_step} = less;
        end else begin : g_one_step
          /* verilator lint_off UNUSEDSIGNAL */
          wire unused_take = take_plain;  // always 0 here
          wire [WW-1:0] unused_plain_whole = plain_whole;  // the same as the step
          /* verilator lint_on UNUSEDSIGNAL */
          (* keep *) wire [WW-1:0] base = integ_whole + step_whole + {{(WW - 1) {1'b0}}, integ_whole_carry};
          (* keep *) wire [4*DW-1:0] less = {
            {upper[WW-1], upper} - {step_whole[WW-1], step_whole},
            {lower[WW-1], lower} - {step_whole[WW-1], step_whole},
            {upper_next[WW-1], upper_next} - {step_whole[WW-1], step_whole},
            {lower_next[WW-1], lower_next} - {step_whole[WW-1], step_whole}
          };

          assign whole_base = base;
          assign {upper_less_step, lower_less_step, upper_next_less_step, lower_next_less_step} = less;
        end

        wire [DW-1:0] integ_room = {integ_whole[WW-1], integ_whole} + {{(DW - 1) {1'b0}}, integ_whole_carry};
        wire [DW-1:0] room_upper = upper_less_step - integ_room;
        wire [DW-1:0] room_lower = lower_less_step - integ_room;
        wire [DW-1:0] room_upper_next = upper_next_less_step - integ_room;
        wire [DW-1:0] room_lower_next = lower_next_less_step - integ_room;

        // Place of each room: bit 0 negative, bit 1 zero, and for a lower
        // limit bit 2 one.
        (* keep *) wire [UPPER_FLAGS-1:0] place_upper = {room_upper == {DW{1'b0}}, room_upper[DW-1]};
        (* keep *) wire [LOWER_FLAGS-1:0] place_lower = {
          room_lower == {{(DW - 1) {1'b0}}, 1'b1}, room_lower == {DW{1'b0}}, room_lower[DW-1]
        };
        (* keep *) wire [UPPER_FLAGS-1:0] place_upper_next = {room_upper_next == {DW{1'b0}}, room_upper_next[DW-1]};
        (* keep *) wire [LOWER_FLAGS-1:0] place_lower_next = {
          room_lower_next == {{(DW - 1) {1'b0}}, 1'b1}, room_lower_next == {DW{1'b0}}, room_lower_next[DW-1]
        };

        // Update clamp to the limits in force, the upper limit first.
        wire crossed = $signed(upper) < $signed(lower);
        wire crossed_next = $signed(upper_next) < $signed(lower_next);
        wire above = exceeds(place_upper, carry);
        wire below = above ? crossed : falls_short(place_lower, carry);
        wire updated = update & ~mask[index];
        wire clamped = above | below;

        // The sum against the limits after a commit.
        wire sum_above = exceeds(place_upper_next, carry);
        wire sum_below = sum_above ? crossed_next : falls_short(place_lower_next, carry);
        wire [BEQ_COEF_W:0] sum_clamp = {
          sum_below ? lower_next[BEQ_COEF_W-1:0] : sum_above ? upper_next[BEQ_COEF_W-1:0] : sum_whole,
          sum_above | sum_below
        };

        // The set's value apart from an updated coefficient at a boundary:
        // a load, the integrator at a masked boundary, or held. It and both
        // limits in force are clamped to the limits after a commit from
        // flops, so that the update's decisions only pick among them.
        wire late = boundary_now & updated & ~load[index];
        wire [BEQ_COEF_W-1:0] early_field = load[index] ? value : boundary_now ? held_whole : active_q;
        wire [BEQ_COEF_W:0] early_value = {IS_SIGNED & early_field[BEQ_COEF_W-1], early_field};

        wire [BEQ_COEF_W:0] early_clamp = commit_clamp(early_value, lower_next[BEQ_COEF_W:0], upper_next[BEQ_COEF_W:0]);
        wire [BEQ_COEF_W:0] upper_clamp = commit_clamp(
            upper[BEQ_COEF_W:0], lower_next[BEQ_COEF_W:0], upper_next[BEQ_COEF_W:0]
        );
        wire [BEQ_COEF_W:0] lower_clamp = commit_clamp(
            lower[BEQ_COEF_W:0], lower_next[BEQ_COEF_W:0], upper_next[BEQ_COEF_W:0]
        );
        wire early_commit = commit & early_clamp[0];
        wire upper_commit = commit & upper_clamp[0];
        wire lower_commit = commit & lower_clamp[0];
        wire sum_commit = commit & sum_clamp[0];
        wire [BEQ_COEF_W-1:0] early_set = early_commit ? early_clamp[BEQ_COEF_W:1] : early_field;
        wire [BEQ_COEF_W-1:0] upper_set = upper_commit ? upper_clamp[BEQ_COEF_W:1] : upper[BEQ_COEF_W-1:0];
        wire [BEQ_COEF_W-1:0] lower_set = lower_commit ? lower_clamp[BEQ_COEF_W:1] : lower[BEQ_COEF_W-1:0];
        wire [BEQ_COEF_W-1:0] sum_set = sum_commit ? sum_clamp[BEQ_COEF_W:1] : sum_whole;

        // Next override and active set. Without an update, or under a load,
        // only a commit clamp overrides the integrator. An update that
        // clamps overrides it with the limit, or with the commit clamp of
        // the value that the set takes.
        reg override_next;
        reg [BEQ_COEF_W-1:0] override_whole_next;
        reg override_ones_next;
        reg [BEQ_COEF_W-1:0] active_next;
        reg clamp_next;

        always @(*) begin
          active_next         = early_set;
          override_next       = override_q | early_commit;
          override_whole_next = early_commit ? early_set : override_whole_q;
          override_ones_next  = override_ones_q & ~early_commit;
          clamp_next          = early_commit;
          if (load[index]) begin
            override_next       = 1'b1;
            override_whole_next = early_set;
            override_ones_next  = 1'b0;
          end else if (late) begin
            if (below) begin
              active_next         = lower_set;
              override_next       = 1'b1;
              override_whole_next = lower_set;
              override_ones_next  = 1'b0;
              clamp_next          = 1'b1;
            end else if (above) begin
              active_next         = upper_set;
              override_next       = 1'b1;
              override_whole_next = upper_set;
              override_ones_next  = ~upper_commit;
              clamp_next          = 1'b1;
            end else begin
              active_next         = sum_set;
              override_next       = sum_commit;
              override_whole_next = sum_set;
              override_ones_next  = 1'b0;
              clamp_next          = sum_commit;
            end
          end else if (updated) begin
            override_next       = clamped | early_commit;
            override_whole_next = early_commit ? early_set : below ? lower[BEQ_COEF_W-1:0] : upper[BEQ_COEF_W-1:0];
            override_ones_next  = ~early_commit & ~below;
            clamp_next          = clamped | early_commit;
          end
        end

        assign clamp_now[index] = clamp_next;

        // The sums load on every update, the override where an update
        // clamps, a commit clamps or a load wins.
        always @(posedge gclk or negedge rst_n) begin
          if (!rst_n) begin
            whole_q         <= {WW{1'b0}};
            whole_carry_q   <= 1'b0;
            fraction_q      <= FRAC_ZERO;
            segment_carry_q <= {SEGMENTS{1'b0}};
          end else if (updated) begin
            whole_q         <= whole_base;
            whole_carry_q   <= carry;
            fraction_q      <= fraction;
            segment_carry_q <= segment_carry;
          end
        end

        always @(posedge gclk or negedge rst_n) begin
          if (!rst_n) begin
            override_q          <= 1'b1;
            override_fraction_q <= 1'b1;
            override_whole_q    <= RESET_VALUE;
            override_ones_q     <= 1'b0;
            active_q            <= RESET_VALUE;
          end else begin
            override_q          <= override_next;
            override_fraction_q <= override_next;
            override_whole_q    <= override_whole_next;
            override_ones_q     <= override_ones_next;
            if (load[index] || boundary_now || commit) begin
              active_q <= active_next;
            end
          end
        end
      end

      assign coef[BEQ_COEF_W*index+:BEQ_COEF_W] = active_q;
    end
  endgenerate

  // EVENTS AND STATUS
  reg adapting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp      <= {NCOEF{1'b0}};
      boundary   <= 1'b0;
      restart    <= 1'b0;
      adapting_q <= 1'b0;
    end else begin
      clamp      <= clamp_now;
      boundary   <= boundary_now;
      restart    <= commit;
      adapting_q <= adapt_enable & ~adapt_freeze;
    end
  end

  assign adapting = adapting_q;

endmodule
