// Sign-sign LMS adaptation of the coefficient set on the sampled lanes, with the active set.
module beq_adapt #(
    parameter integer LANES    = 112,
    parameter integer FFE_POST = 5,
    parameter integer NTAPS    = FFE_POST + 3,
    parameter integer NCOEF    = NTAPS + 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               test_en,
    // ADC word at edge n
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [7*LANES-1:0] adc_data,      // only the sign bits are read
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire               adc_valid,
    input  wire               adapt_freeze,
    // control from the registers
    input  wire               adapt_enable,
    input  wire [        2:0] u_log2,
    input  wire [        3:0] mu_fast,
    input  wire [        3:0] mu_slow,
    input  wire [       15:0] fast_sets,
    input  wire               gear_restart,
    // The main tap is never adapted, so its mask bit and limits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  NCOEF-1:0] mask,
    input  wire [8*NCOEF-1:0] limit_lower,
    input  wire [8*NCOEF-1:0] limit_upper,
    /* verilator lint_on UNUSEDSIGNAL */
    // software loads
    input  wire [  NCOEF-1:0] load,
    input  wire [8*NCOEF-1:0] load_value,
    input  wire               coef_reset,
    // DFE port, edge n+9
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2*LANES-1:0] dfe_dec,       // only the level signs are read
    input  wire [  LANES-1:0] dfe_esign,
    input  wire               dfe_valid,     // read by the bound checker alone
    input  wire [        3:0] dfe_phase,
    input  wire [        1:0] dfe_prior,
    /* verilator lint_on UNUSEDSIGNAL */
    // active set
    output wire [8*NCOEF-1:0] coef,
    // events
    output reg  [  NCOEF-1:0] clamp,
    output reg                boundary,
    output reg                restart,
    // status
    output wire               adapting,
    output wire               slow_gear,
    output wire               gate_enable
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUPS = LANES / BEQ_SAMPLE_STRIDE;  // sampled lanes a word
  localparam integer MAIN = BEQ_FFE_PRE;
  localparam integer COEF_L = NTAPS;
  localparam integer COEF_H1 = NTAPS + 1;
  localparam integer INTEG_W = BEQ_COEF_W + BEQ_ADAPT_FRAC;
  localparam integer SUM_W = INTEG_W + 2;  // shifted step
  localparam integer COUNT_W = 4;  // update count, -7 to 7
  localparam integer STEP_W = COUNT_W + BEQ_ADAPT_FRAC;  // count shifted by up to 15
  localparam integer SET_W = 7;  // set counter, below the largest U
  localparam integer EXT_W = FFE_POST + LANES + BEQ_FFE_PRE;
  localparam integer XS_W = GROUPS * NTAPS;
  localparam integer XS_STAGES = BEQ_LAT_DFE + 1;  // sign words registered at edges n to n+9
  localparam integer FLAG_STAGES = BEQ_LAT_UPDATE;  // adaptation flags at edges n to n+10
  localparam [BEQ_ADAPT_FRAC-1:0] FRAC_ZERO = {BEQ_ADAPT_FRAC{1'b0}};
  localparam [BEQ_ADAPT_FRAC-1:0] FRAC_ONES = {BEQ_ADAPT_FRAC{1'b1}};
  localparam [BEQ_PHASE_W-1:0] TAIL_PHASES = FFE_POST[BEQ_PHASE_W-1:0];  // first sampled lanes that reach the tail
  localparam [COUNT_W-1:0] COUNT_OFFSET = GROUPS[COUNT_W-1:0];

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

  // ONES OF THE SAMPLED LANES
  function [COUNT_W-1:0] ones(input [GROUPS-1:0] bits);
    integer position;
    begin
      ones = {COUNT_W{1'b0}};
      for (position = 0; position < GROUPS; position = position + 1) begin
        ones = ones + {{(COUNT_W - 1) {1'b0}}, bits[position]};
      end
    end
  endfunction

  // CLOCK GATE
  wire word_now;
  wire load_now;
  reg [FLAG_STAGES-1:0] flag_q;
  wire gclk;

  assign word_now = adc_valid & adapt_enable & ~adapt_freeze;
  assign load_now = (|load) | coef_reset;
  assign gate_enable = word_now | (|flag_q) | load_now;

  blt_clock_gate u_gate (
      .clk    (clk),
      .enable (gate_enable),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // ADAPTATION FLAGS
  // Flag k is registered at edge n+k for word n. The chain only shifts on
  // gated edges, which is safe because the gate closes only once it is empty.
  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q <= {FLAG_STAGES{1'b0}};
    end else begin
      flag_q <= {flag_q[FLAG_STAGES-2:0], word_now};
    end
  end

  wire update = flag_q[FLAG_STAGES-1];

  // VALID-WORD PHASE
  reg [BEQ_PHASE_W-1:0] phase_q;
  wire [BEQ_PHASE_W-1:0] phase_next;

  assign phase_next = phase_q + {{(BEQ_PHASE_W - 1) {1'b0}}, adc_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {BEQ_PHASE_W{1'b0}};
    end else begin
      phase_q <= phase_next;
    end
  end

  // ADC SIGNS
  wire [LANES-1:0] word_sign;
  wire [FFE_POST-1:0] tail_sign;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign
      assign word_sign[lane] = adc_data[BEQ_ADC_W*lane+BEQ_ADC_W-1];
    end
  endgenerate

  assign tail_sign = adc_valid ? word_sign[LANES-1-:FFE_POST] : {FFE_POST{1'b0}};

  // PREVIOUS WORD TAIL
  // The post-cursor signs of the first sampled lane reach into the previous
  // word, which is sampled before the next word's adaptation is known, so
  // this register runs outside the gate. It loads only when the next word's
  // phase puts that lane within reach of the tail.
  reg [FFE_POST-1:0] tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {FFE_POST{1'b0}};
    end else if (phase_next < TAIL_PHASES) begin
      tail_q <= tail_sign;
    end
  end

  // SAMPLED-LANE X SIGNS, EDGE N
  // Bit t of group i is the sign of x(k+2-t) for the sampled lane k, taken
  // from the window of previous tail, this word and the first two lanes of
  // the next word. The next word's lanes are patched in one edge later.
  wire [EXT_W-1:0] sign_window;
  wire [ XS_W-1:0] xs_select;

  assign sign_window = {{BEQ_FFE_PRE{1'b0}}, word_sign, tail_q};

  genvar group;
  genvar tap;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_xs_group
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_xs_tap
        wire [BEQ_SAMPLE_STRIDE-1:0] candidates;
        assign candidates = sign_window[BEQ_SAMPLE_STRIDE*group+BEQ_FFE_PRE-tap+FFE_POST+:BEQ_SAMPLE_STRIDE];
        assign xs_select[group*NTAPS+tap] = candidates[phase_q];
      end
    end
  endgenerate

  // X SIGN DELAY, EDGES N TO N+9
  // At edge n+1 the phase counter has moved past word n, which was valid, so
  // phases 0 and 15 there stand for word phases 15 and 14.
  localparam integer LAST_GROUP = (GROUPS - 1) * NTAPS;

  reg  [XS_STAGES*XS_W-1:0] xs_q;
  wire [          XS_W-1:0] xs_patched;
  wire                      next_lane0;
  wire                      next_lane1;
  wire                      word_phase15;
  wire                      word_phase14;

  assign next_lane0   = adc_valid & word_sign[0];
  assign next_lane1   = adc_valid & word_sign[1];
  assign word_phase15 = (phase_q == {BEQ_PHASE_W{1'b0}});
  assign word_phase14 = (phase_q == {BEQ_PHASE_W{1'b1}});

  generate
    if (GROUPS > 1) begin : g_patch_rest
      assign xs_patched[LAST_GROUP-1:0] = xs_q[LAST_GROUP-1:0];
    end
  endgenerate
  assign xs_patched[LAST_GROUP] = word_phase15 ? next_lane1 : word_phase14 ? next_lane0 : xs_q[LAST_GROUP];
  assign xs_patched[LAST_GROUP+1] = word_phase15 ? next_lane0 : xs_q[LAST_GROUP+1];
  assign xs_patched[XS_W-1:LAST_GROUP+2] = xs_q[XS_W-1:LAST_GROUP+2];

  always @(posedge gclk) begin
    xs_q <= {xs_q[(XS_STAGES-1)*XS_W-1:XS_W], xs_patched, xs_select};
  end

  wire [XS_W-1:0] xs_dfe = xs_q[(XS_STAGES-1)*XS_W+:XS_W];

  // DFE PORT SELECT, EDGE N+10
  // Lane -1 of the word is the DFE's previous decision for lane 0.
  wire [   LANES:0] level_sign;
  wire [GROUPS-1:0] error_sign;
  wire [GROUPS-1:0] current_sign;
  wire [GROUPS-1:0] previous_sign;

  assign level_sign[0] = dfe_prior[1];
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_level_sign
      assign level_sign[lane+1] = dfe_dec[BEQ_DEC_W*lane+1];
    end

    for (group = 0; group < GROUPS; group = group + 1) begin : g_dfe_group
      wire [BEQ_SAMPLE_STRIDE-1:0] error_lanes = dfe_esign[BEQ_SAMPLE_STRIDE*group+:BEQ_SAMPLE_STRIDE];
      wire [BEQ_SAMPLE_STRIDE-1:0] current_lanes = level_sign[BEQ_SAMPLE_STRIDE*group+1+:BEQ_SAMPLE_STRIDE];
      wire [BEQ_SAMPLE_STRIDE-1:0] previous_lanes = level_sign[BEQ_SAMPLE_STRIDE*group+:BEQ_SAMPLE_STRIDE];
      assign error_sign[group] = error_lanes[dfe_phase];
      assign current_sign[group] = current_lanes[dfe_phase];
      assign previous_sign[group] = previous_lanes[dfe_phase];
    end
  endgenerate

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
  wire [  BEQ_MU_W-1:0] shift_next;

  assign restart_now = coef_reset | gear_restart;
  assign fast_count = restart_gear_q ? {BEQ_FAST_W{1'b0}} : fast_count_q;
  assign fast_count_up = fast_count + 1'b1;
  assign fast_below = (fast_count < fast_sets);
  assign fast_below_up = (fast_count_up < fast_sets);
  assign fast_step = boundary_now & fast_below;
  assign fast_after = restart_now ? (fast_sets != {BEQ_FAST_W{1'b0}}) : fast_step ? fast_below_up : fast_below;
  assign shift_next = fast_below ? ~mu_fast : ~mu_slow;  // 15 - mu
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

  // STEPS AND INTEGRATORS, EDGES N+10 AND N+11
  // Every term of a count is +1 where the error bit and the other sign bit
  // differ: the tap term is the negated product, and a level sign bit of 1 is
  // positive. The shifted step is registered at n+10. The limits and mask
  // reach the update cycle straight from their ports, so the whole part of
  // the sum and both limit compares are formed for either carry out of the
  // fraction, which then selects. The limits have whole-LSB fractions, so the
  // clamp compares only the whole part.
  localparam integer WHOLE_W = SUM_W - BEQ_ADAPT_FRAC;
  localparam integer DIFF_W = WHOLE_W + 2;

  genvar index;
  genvar member;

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
        localparam IS_SIGNED = (index != COEF_L);

        // step, edge n+10
        wire [GROUPS-1:0] plus;
        wire [COUNT_W-1:0] count;
        wire signed [STEP_W-1:0] count_ext;
        reg [STEP_W-1:0] step_q;

        if (index == COEF_L) begin : g_level
          assign plus = error_sign ^ current_sign;
        end else if (index == COEF_H1) begin : g_h1
          assign plus = error_sign ^ previous_sign;
        end else begin : g_tap
          for (member = 0; member < GROUPS; member = member + 1) begin : g_member
            assign plus[member] = error_sign[member] ^ xs_dfe[member*NTAPS+index];
          end
        end

        assign count = (ones(plus) << 1) - COUNT_OFFSET;
        assign count_ext = {{(STEP_W - COUNT_W) {count[COUNT_W-1]}}, count};

        always @(posedge gclk) begin
          step_q <= count_ext <<< shift_next;
        end

        // update, edge n+11
        reg [INTEG_W-1:0] integ_q;
        wire [BEQ_COEF_W-1:0] lower = limit_lower[BEQ_COEF_W*index+:BEQ_COEF_W];
        wire [BEQ_COEF_W-1:0] upper = limit_upper[BEQ_COEF_W*index+:BEQ_COEF_W];
        wire [SUM_W-1:0] step = {{(SUM_W - STEP_W) {step_q[STEP_W-1]}}, step_q};
        wire [BEQ_ADAPT_FRAC:0] fraction = {1'b0, integ_q[BEQ_ADAPT_FRAC-1:0]} + {1'b0, step[BEQ_ADAPT_FRAC-1:0]};
        wire carry = fraction[BEQ_ADAPT_FRAC];
        wire signed [DIFF_W-1:0] integ_whole;
        wire signed [DIFF_W-1:0] step_whole = {{(DIFF_W - WHOLE_W) {step[SUM_W-1]}}, step[SUM_W-1:BEQ_ADAPT_FRAC]};
        wire signed [DIFF_W-1:0] lower_whole;
        wire signed [DIFF_W-1:0] upper_whole;
        wire [BEQ_COEF_W-1:0] whole_carry0;
        wire [BEQ_COEF_W-1:0] whole_carry1;
        wire signed [DIFF_W-1:0] room_upper;
        wire signed [DIFF_W-1:0] room_lower;
        wire crossed;
        wire above;
        wire below;
        wire adapt;
        wire [INTEG_W-1:0] clamped;
        wire [INTEG_W-1:0] integ_new;

        if (IS_SIGNED) begin : g_signed
          assign integ_whole = {{(DIFF_W - BEQ_COEF_W) {integ_q[INTEG_W-1]}}, integ_q[INTEG_W-1-:BEQ_COEF_W]};
          assign lower_whole = {{(DIFF_W - BEQ_COEF_W) {lower[BEQ_COEF_W-1]}}, lower};
          assign upper_whole = {{(DIFF_W - BEQ_COEF_W) {upper[BEQ_COEF_W-1]}}, upper};
        end else begin : g_unsigned
          assign integ_whole = {{(DIFF_W - BEQ_COEF_W) {1'b0}}, integ_q[INTEG_W-1-:BEQ_COEF_W]};
          assign lower_whole = {{(DIFF_W - BEQ_COEF_W) {1'b0}}, lower};
          assign upper_whole = {{(DIFF_W - BEQ_COEF_W) {1'b0}}, upper};
        end

        // The whole part of the sum is integ_whole + step_whole + carry.
        assign whole_carry0 = integ_q[INTEG_W-1-:BEQ_COEF_W] + step[BEQ_ADAPT_FRAC+:BEQ_COEF_W];
        assign whole_carry1 = whole_carry0 + 1'b1;
        assign room_upper = upper_whole - integ_whole - step_whole;
        assign room_lower = integ_whole + step_whole - lower_whole;
        assign crossed = upper_whole < lower_whole;
        assign above = carry ? (room_upper < 1) : (room_upper < 0);
        assign below = carry ? (room_lower < -1) : (room_lower < 0);

        // The upper limit applies first, so the lower one wins where they cross.
        assign clamped = (above && crossed) || (!above && below) ? {lower, FRAC_ZERO} :
            above ? {upper, FRAC_ONES} :
            {carry ? whole_carry1 : whole_carry0, fraction[BEQ_ADAPT_FRAC-1:0]};
        assign adapt = update & ~mask[index];
        assign integ_new = adapt ? clamped : integ_q;
        assign clamp_now[index] = adapt & ~load[index] & (above | below);

        always @(posedge gclk or negedge rst_n) begin
          if (!rst_n) begin
            integ_q  <= {RESET_VALUE, FRAC_ZERO};
            active_q <= RESET_VALUE;
          end else if (load[index]) begin
            integ_q  <= {value, FRAC_ZERO};
            active_q <= value;
          end else begin
            integ_q <= integ_new;
            if (boundary_now) begin
              active_q <= integ_new[INTEG_W-1-:BEQ_COEF_W];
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
      restart    <= load_now;
      adapting_q <= adapt_enable & ~adapt_freeze;
    end
  end

  assign adapting = adapting_q;

endmodule
