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
  localparam integer DEC_SUM_W = BEQ_DEC_W + $clog2(GROUPS + 1);
  localparam integer SET_W = (1 << BEQ_U_LOG2_W) - 1;  // set counter, below the largest U
  localparam integer WINDOW_LANES = FFE_POST + LANES + BEQ_FFE_PRE;
  localparam integer ENTRIES = NTAPS - 1;  // adapted taps, the main tap left out
  localparam integer ROW_W = GROUPS * ENTRIES * X_W;  // samples of the sampled lanes
  localparam integer STAGE_W = ROW_W + BEQ_PHASE_W + BEQ_LEVEL_W + 1;  // samples, phase, L and lane 0 cut
  localparam integer LINE_STAGES = BEQ_LAT_DFE;  // samples registered at edges n to n+8
  localparam integer FLAGS = BEQ_LAT_UPDATE;  // adaptation flags at edges n to n+10
  localparam integer LAST_GROUP = GROUPS - 1;
  localparam [BEQ_PHASE_W-1:0] TAIL_PHASES = FFE_POST[BEQ_PHASE_W-1:0];  // first sampled lanes that reach the tail
  localparam integer LAST_LANE = BEQ_SAMPLE_STRIDE - 1;
  localparam integer OFFSET = 3 * GROUPS;  // the sum of 2d-3 over the groups is 2 sum(d) - 3 GROUPS
  localparam integer CUT_GROUPS_OFFSET = OFFSET - 3;
  localparam [BEQ_PHASE_W-1:0] PHASE_LAST = LAST_LANE[BEQ_PHASE_W-1:0];
  localparam [BEQ_PHASE_W-1:0] PHASE_NEXT_TO_LAST = PHASE_LAST - 1'b1;
  localparam [BEQ_GRAD_W-1:0] LEVEL_OFFSET = OFFSET[BEQ_GRAD_W-1:0];
  localparam [BEQ_GRAD_W-1:0] CUT_OFFSET = CUT_GROUPS_OFFSET[BEQ_GRAD_W-1:0];  // the same without lane 0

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

  // FIRST WORD AFTER A GAP
  // On the first valid word after reset or after invalid words, lane 0 pairs
  // the zero sample before it with the DFE's held decision, so it leaves the
  // sums that reach into k-1 (h1 and the residual of c(+1)).
  reg  valid_before_q;
  wire lane0_cut = adc_valid & ~valid_before_q & (phase_q == {BEQ_PHASE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before_q <= 1'b0;
    end else begin
      valid_before_q <= adc_valid;
    end
  end

  // PREVIOUS WORD TAIL
  // The post-cursor samples of the first sampled lane reach into the
  // previous word, which is sampled before the next word's adaptation is
  // known, so this register runs outside the gate. It loads only when the
  // next word's phase puts that lane within reach of the tail. Both phase
  // compares come from the flop, so the late ADC valid only selects.
  localparam integer TAIL_W = FFE_POST * X_W;

  reg  [     TAIL_W-1:0] tail_q;
  wire [BEQ_PHASE_W-1:0] phase_plus = phase_q + 1'b1;
  wire                   tail_held = (phase_q < TAIL_PHASES);
  wire                   tail_moved = (phase_plus < TAIL_PHASES);
  wire                   tail_load = adc_valid ? tail_moved : tail_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {TAIL_W{1'b0}};
    end else if (tail_load) begin
      tail_q <= adc_data[BEQ_ADC_W*LANES-1-:TAIL_W] & {TAIL_W{adc_valid}};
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
  // Stage s holds word n after edge n+s with its phase, L and lane 0 cut. At
  // edge n+1 the last group takes lanes 0 and 1 of the next word for x(k+1)
  // and x(k+2) at phases 14 and 15, zero where the next word is invalid.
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
    stage_q <= {stage_q[(LINE_STAGES-1)*STAGE_W-1:STAGE_W], patched, lane0_cut, word_level, phase_q, row_select};
  end

  // LAST STAGE, EDGE N+9
  // The stage takes, for every adapted tap, the negated sum of its samples,
  // and each group the phase one-hot. A tap's update sum is then
  // 2 * sum(x where the error is negative) - sum(x), so the error signs of
  // the next cycle only mask the samples.
  wire [STAGE_W-1:0] line_end = stage_q[(LINE_STAGES-1)*STAGE_W+:STAGE_W];
  wire [ROW_W-1:0] line_row = line_end[ROW_W-1:0];
  wire [BEQ_PHASE_W-1:0] line_phase = line_end[ROW_W+:BEQ_PHASE_W];
  wire line_cut = line_end[STAGE_W-1];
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
      wire cut = (group == 0) & line_cut;
      assign residual_rows[group*LEVELS*BEQ_RESID_W+:LEVELS*BEQ_RESID_W] = {
        scaled - level_three, scaled - level_one, scaled + level_one, scaled + level_three
      } & {(LEVELS * BEQ_RESID_W) {~cut}};
    end
  endgenerate

  reg [GROUPS*LEVELS*BEQ_RESID_W-1:0] residual_rows_q;
  reg cut_q;

  always @(posedge gclk) begin
    row_q           <= line_row;
    residual_rows_q <= residual_rows;
    sums_q          <= line_sums;
    cut_q           <= line_cut;
  end

  // DFE PORT SELECT, EDGE N+10
  // Lane -1 of the word is the DFE's previous decision for lane 0. The
  // phase is the one carried with the samples, equal to the DFE's. The
  // residual sum of c(+1) is the deepest path of the cycle, so each group
  // keeps its own copy of the phase and the residual its own selects, which
  // leaves the other sums' loads off that path.
  wire [BEQ_DEC_W*(LANES+1)-1:0] decisions = {dfe_dec, dfe_prior};
  wire [GROUPS-1:0] error_sign;
  wire [BEQ_DEC_W*GROUPS-1:0] current_dec;
  wire [BEQ_DEC_W*GROUPS-1:0] previous_dec;
  (* dont_touch *) wire [GROUPS-1:0] residual_sign;
  (* dont_touch *) wire [BEQ_DEC_W*GROUPS-1:0] residual_levels;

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
      (* keep *) reg [BEQ_SAMPLE_STRIDE-1:0] hot_q;

      always @(posedge gclk) begin
        hot_q <= {{(BEQ_SAMPLE_STRIDE - 1) {1'b0}}, 1'b1} << line_phase;
      end

      assign error_sign[group] = select_bit(dfe_esign[LANE0+:BEQ_SAMPLE_STRIDE], hot_q);
      assign residual_sign[group] = select_bit(dfe_esign[LANE0+:BEQ_SAMPLE_STRIDE], hot_q);
      assign residual_levels[BEQ_DEC_W*group+:BEQ_DEC_W] = select_dec(group_dec[0+:GROUP_DEC_W], hot_q);
      assign current_dec[BEQ_DEC_W*group+:BEQ_DEC_W] = select_dec(group_dec[BEQ_DEC_W+:GROUP_DEC_W], hot_q);
      assign previous_dec[BEQ_DEC_W*group+:BEQ_DEC_W] = select_dec(group_dec[0+:GROUP_DEC_W], hot_q);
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

  function [BEQ_GRAD_W-1:0] level_sum(input [BEQ_DEC_W*GROUPS-1:0] levels, input [GROUPS-1:0] negative,
                                      input drop_first);
    integer index;
    reg [DEC_SUM_W-1:0] total;
    begin
      total = {DEC_SUM_W{1'b0}};
      for (index = 0; index < GROUPS; index = index + 1) begin
        if (index != 0 || !drop_first) begin
          total = total + {{(DEC_SUM_W - BEQ_DEC_W) {1'b0}},
                           levels[index*BEQ_DEC_W+:BEQ_DEC_W] ^ {BEQ_DEC_W{negative[index]}}};
        end
      end
      level_sum = {{(BEQ_GRAD_W - DEC_SUM_W - 1) {1'b0}}, total, 1'b0} - (drop_first ? CUT_OFFSET : LEVEL_OFFSET);
    end
  endfunction

  wire [BEQ_RESID_GRAD_W-1:0] residual_sum;

  beq_adapt_residual #(
      .GROUPS(GROUPS)
  ) u_residual (
      .rows    (residual_rows_q),
      .levels  (residual_levels),
      .negative(residual_sign),
      .sum     (residual_sum)
  );


  // SET COUNTER
  // full_q holds, for every U_LOG2, whether the count plus one reaches the
  // set size, formed ahead from the count's next value. The boundary, which
  // every coefficient reads early in the update cycle, then takes one select
  // by U_LOG2 as seen at the edge.
  localparam integer SIZES = 1 << BEQ_U_LOG2_W;

  reg  [SET_W-1:0] set_count_q;
  reg  [SIZES-1:0] full_q;
  reg  [SET_W-1:0] set_count_next;
  wire [SET_W-1:0] set_count_plus;
  wire             boundary_now;

  function [SIZES-1:0] reached(input [SET_W-1:0] count);
    integer size;
    reg [SET_W:0] plus;
    begin
      plus = {1'b0, count} + 1'b1;
      for (size = 0; size < SIZES; size = size + 1) begin
        reached[size] = (plus >= ({{SET_W{1'b0}}, 1'b1} << size));
      end
    end
  endfunction

  localparam [SIZES-1:0] FULL_RESET = reached({SET_W{1'b0}});

  assign set_count_plus = set_count_q + 1'b1;
  assign boundary_now   = update & full_q[u_log2];

  always @(*) begin
    set_count_next = set_count_q;
    if (coef_reset || boundary_now) begin
      set_count_next = {SET_W{1'b0}};
    end else if (update) begin
      set_count_next = set_count_plus;
    end
  end

  // GEAR, EDGE N+10
  // The step of the next update is chosen from the fast-set count and the
  // gear fields as they stand before this edge, so it comes from flops only.
  // A restart, gated or not, is held in restart_gear_q and reads as a zero
  // count until the next gated edge folds it in. FAST_SETS changes only with
  // a restart, so slow_q stays valid against it. The slow flag is thus the
  // count's compare with FAST_SETS as it stands, and it picks the step shift
  // without the compare's carry chain.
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
  assign mu_next = slow_gear ? mu_slow : mu_fast;
  assign slow_gear = restart_gear_q ? (fast_sets == {BEQ_FAST_W{1'b0}}) : slow_q;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      set_count_q  <= {SET_W{1'b0}};
      full_q       <= FULL_RESET;
      fast_count_q <= {BEQ_FAST_W{1'b0}};
      slow_q       <= 1'b0;
    end else begin
      set_count_q  <= set_count_next;
      full_q       <= reached(set_count_next);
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


  // COEFFICIENTS
  // c(+1) takes its sum on x(k-1) in place of the residual while h1 takes no
  // update: h1 masked, or its integrator at a limit in force, both as seen
  // at the update edge.
  wire [NCOEF-1:0] clamp_now;
  wire [BEQ_COEF_W-1:0] h1_value;
  wire h1_idle = mask[COEF_H1] | (h1_value == limit_lower[BEQ_COEF_W*COEF_H1+:BEQ_COEF_W]) |
      (h1_value == limit_upper[BEQ_COEF_W*COEF_H1+:BEQ_COEF_W]);

  genvar index;
  generate
    for (index = 0; index < NCOEF; index = index + 1) begin : g_coef
      localparam [BEQ_COEF_W-1:0] RESET_VALUE = reset_value(index);

      wire [BEQ_COEF_W-1:0] loaded = load_value[BEQ_COEF_W*index+:BEQ_COEF_W];
      wire [BEQ_COEF_W-1:0] active;

      if (index == MAIN) begin : g_main
        reg [BEQ_COEF_W-1:0] active_q;

        always @(posedge gclk or negedge rst_n) begin
          if (!rst_n) begin
            active_q <= RESET_VALUE;
          end else if (load[index]) begin
            active_q <= loaded;
          end
        end

        assign active = active_q;
        assign clamp_now[index] = 1'b0;
      end else begin : g_adapted
        localparam IS_SIGNED = (index != COEF_L);
        localparam integer GRAD_BITS = (index == COEF_C1) ? BEQ_RESID_GRAD_W : BEQ_GRAD_W;
        localparam integer SHIFT = (index == COEF_L || index == COEF_H1) ? 0 : BEQ_TAP_GRAD_SHIFT;
        // whole part of integrator plus step, up to 14 bits for the residual
        // step of c(+1)
        localparam integer WHOLE_W = (index == COEF_C1) ? BEQ_RESID_GRAD_W - BEQ_TAP_GRAD_SHIFT : BEQ_COEF_W + 2;

        wire [BEQ_GRAD_W-1:0] plain;
        wire [ GRAD_BITS-1:0] gradient;
        wire [ GRAD_BITS-1:0] plain_wide;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [BEQ_COEF_W-1:0] whole;  // read for h1 alone
        /* verilator lint_on UNUSEDSIGNAL */

        if (index == COEF_L) begin : g_level
          assign plain = level_sum(current_dec, error_sign, 1'b0);
        end else if (index == COEF_H1) begin : g_h1
          assign plain = level_sum(previous_dec, error_sign, cut_q);
        end else begin : g_tap
          localparam integer ENTRY = entry_of(index);
          wire [GROUPS*X_W-1:0] samples;
          for (group = 0; group < GROUPS; group = group + 1) begin : g_member
            assign samples[group*X_W+:X_W] = row_q[(group*ENTRIES+ENTRY)*X_W+:X_W];
          end
          assign plain = tap_sum(samples, error_sign, sums_q[ENTRY*BEQ_GRAD_W+:BEQ_GRAD_W]);
        end

        if (GRAD_BITS > BEQ_GRAD_W) begin : g_widen
          assign plain_wide = {{(GRAD_BITS - BEQ_GRAD_W) {plain[BEQ_GRAD_W-1]}}, plain};
        end else begin : g_same
          assign plain_wide = plain;
        end

        if (index == COEF_C1) begin : g_residual
          assign gradient = residual_sum;
        end else begin : g_plain
          assign gradient = plain_wide;
        end

        if (index == COEF_H1) begin : g_h1_value
          assign h1_value = whole;
        end

        beq_adapt_integ #(
            .GRAD_W     (GRAD_BITS),
            .SHIFT      (SHIFT),
            .WHOLE_W    (WHOLE_W),
            .SIGNED     (IS_SIGNED),
            .ALTERNATE  (index == COEF_C1),
            .RESET_VALUE({{(32 - BEQ_COEF_W) {1'b0}}, RESET_VALUE})
        ) u_integ (
            .clk               (gclk),
            .rst_n             (rst_n),
            .gradient          (gradient),
            .gradient_alternate(plain_wide),
            .mu                (mu_next),
            .take_alternate    (h1_idle),
            .update            (update),
            .masked            (mask[index]),
            .boundary          (boundary_now),
            .commit            (commit),
            .load              (load[index]),
            .load_value        (loaded),
            .lower_field       (limit_lower[BEQ_COEF_W*index+:BEQ_COEF_W]),
            .upper_field       (limit_upper[BEQ_COEF_W*index+:BEQ_COEF_W]),
            .lower_next_field  (next_lower[BEQ_COEF_W*index+:BEQ_COEF_W]),
            .upper_next_field  (next_upper[BEQ_COEF_W*index+:BEQ_COEF_W]),
            .active            (active),
            .value             (whole),
            .clamp             (clamp_now[index])
        );
      end

      assign coef[BEQ_COEF_W*index+:BEQ_COEF_W] = active;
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
