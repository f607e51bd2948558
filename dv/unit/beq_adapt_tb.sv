module beq_adapt_tb;

  parameter int LANES = 112;
  parameter int FFE_POST = 5;
  parameter int WORDS = 24000;

  localparam int NTAPS = FFE_POST + 3;
  localparam int NCOEF = NTAPS + 2;
  localparam int GROUPS = LANES / 16;
  localparam int MAIN = 2;
  localparam int COEF_L = NTAPS;
  localparam int COEF_H1 = NTAPS + 1;
  localparam int FRAC = 20;  // integrator bits below the coefficient
  localparam int TAP_SHIFT = 2;  // tap updates scaled down against L and h1
  localparam int COEF_C1 = 3;  // tap c(+1), which regresses on the residual while h1 adapts
  localparam int W = 10;  // coefficient slot
  localparam int DFE_LATENCY = 9;
  localparam int UPDATE_LATENCY = 11;
  localparam int GATE_BOUND = 12;
  localparam int RING = 32;
  localparam int SEGMENT = 600;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 test_en;
  logic [  7*LANES-1:0] adc_data;
  logic                 adc_valid;
  logic                 adapt_freeze;
  logic                 adapt_enable;
  logic [          2:0] u_log2;
  logic [          3:0] mu_fast;
  logic [          3:0] mu_slow;
  logic [         15:0] fast_sets;
  logic                 gear_restart;
  logic [    NCOEF-1:0] mask;
  logic [    NCOEF-1:0] mask_next;  // ADAPT_MASK after the next edge, written like a register
  logic [  W*NCOEF-1:0] limit_lower;
  logic [  W*NCOEF-1:0] limit_upper;
  logic [  W*NCOEF-1:0] next_lower;
  logic [  W*NCOEF-1:0] next_upper;
  logic                 commit;
  logic [    NCOEF-1:0] load;
  logic [  W*NCOEF-1:0] load_value;
  logic                 coef_reset;
  logic [  2*LANES-1:0] dfe_dec;
  logic [    LANES-1:0] dfe_esign;
  logic                 dfe_valid;
  logic [          3:0] dfe_phase;
  logic [          1:0] dfe_prior;
  wire  [  W*NCOEF-1:0] coef;
  wire  [    NCOEF-1:0] clamp;
  wire                  boundary;
  wire                  restart;
  wire                  adapting;
  wire                  slow_gear;
  wire                  gate_enable;

  always #1 clk = ~clk;

  beq_adapt #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .adc_data    (adc_data),
      .adc_valid   (adc_valid),
      .adapt_freeze(adapt_freeze),
      .adapt_enable(adapt_enable),
      .u_log2      (u_log2),
      .mu_fast     (mu_fast),
      .mu_slow     (mu_slow),
      .fast_sets   (fast_sets),
      .gear_restart(gear_restart),
      .mask        (mask),
      .limit_lower (limit_lower),
      .limit_upper (limit_upper),
      .next_lower  (next_lower),
      .next_upper  (next_upper),
      .commit      (commit),
      .load        (load),
      .load_value  (load_value),
      .coef_reset  (coef_reset),
      .dfe_dec     (dfe_dec),
      .dfe_esign   (dfe_esign),
      .dfe_valid   (dfe_valid),
      .dfe_phase   (dfe_phase),
      .dfe_prior   (dfe_prior),
      .coef        (coef),
      .clamp       (clamp),
      .boundary    (boundary),
      .restart     (restart),
      .adapting    (adapting),
      .slow_gear   (slow_gear),
      .gate_enable (gate_enable)
  );

  string test_name = "beq_adapt";
  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // COVERAGE COUNTS
  int hits_u[8];
  int fast_updates = 0;
  int slow_updates = 0;
  int gear_switches = 0;
  int gear_writes_ahead = 0;
  int gear_writes_ahead_flip = 0;
  int gear_writes_at_update = 0;
  int boundary_flips = 0;
  int masked_updates = 0;
  int clamps_upper = 0;
  int clamps_lower = 0;
  int clamps_crossed = 0;
  int load_meets_update = 0;
  int load_meets_boundary = 0;
  int coef_resets = 0;
  int limit_commits = 0;
  int commit_clamps_loaded = 0;
  int commit_clamps_held = 0;
  int commit_clamps_boundary = 0;
  int commit_clamps_reset = 0;
  int commit_clamps_after_update = 0;  // the update clamped the value that the commit clamps again
  int commit_clamps_after_upper = 0;  // the same with the update at its upper limit
  int integ_clamps_held = 0;  // a commit clamped an integrator whose value stayed within the limits
  int integ_clamps_updated = 0;  // the same for an integrator updated at the commit edge
  int phase14_next = 0;
  int c1_residual_updates = 0;
  int c1_plain_updates = 0;
  int c1_plain_at_limit = 0;  // h1 unmasked, its integrator at a limit in force
  int lane0_cut_updates = 0;  // lane 0 left out after a gap, h1 updated
  int phase15_next = 0;
  int phase15_next_invalid = 0;
  int freeze_rises_mid_set = 0;
  int freeze_falls_mid_set = 0;
  int quiet_cycles = 0;
  int frozen_cycles = 0;
  int frozen_gate_cycles = 0;
  int boundaries_seen = 0;

  int esign_bias = 0;  // 0 random, 1 all negative errors, 2 all positive
  int sample_span = 64;  // samples drawn from -span to span-1

  // REFERENCE MODEL
  // The rules of the specification, one edge at a time, on the words and
  // DFE results that the testbench made up.
  typedef struct {
    bit seen;
    bit valid;
    bit adapt;
    int phase;
    int level;  // L of the word
    int x[LANES];
    bit [1:0] dec[LANES];
    bit esign[LANES];
    bit [1:0] prior;
    bit after_gap;  // first valid word after reset or after invalid words
  } word_t;

  word_t words[RING];
  longint first_word;  // first edge after the last reset
  int valid_count;
  bit [1:0] last_dec;
  bit last_valid;
  longint last_adapt_word;

  longint integ[NCOEF];
  int active[NCOEF];
  int set_count;
  int fast_count;
  bit step_slow;  // gear of the next update, fixed at the last edge
  bit after_slow;
  int step_mu;
  bit [NCOEF-1:0] expect_clamp;
  bit expect_boundary;
  bit expect_restart;
  bit expect_adapting;

  // Limits in force and the pending (written) ones, as the registers hold them
  int lower_in_force[NCOEF];
  int upper_in_force[NCOEF];
  int lower_pending[NCOEF];
  int upper_pending[NCOEF];

  function automatic int reset_value(input int index);
    if (index == MAIN) return 256;
    if (index == COEF_L) return 128;
    return 0;
  endfunction

  function automatic int reset_lower(input int index);
    if (index == COEF_L) return 0;
    if (index == COEF_H1) return -128;
    return -512;
  endfunction

  function automatic int reset_upper(input int index);
    if (index == COEF_L) return 1023;
    if (index == COEF_H1) return 127;
    return 511;
  endfunction

  // A value in its coefficient's own format: L unsigned 10 bits, taps
  // signed 10 bits, h1 signed 8 bits.
  function automatic int wrap_value(input int value, input int index);
    if (index == COEF_L) return value & 1023;
    if (index == COEF_H1) return ((value + 128) & 255) - 128;
    return ((value + 512) & 1023) - 512;
  endfunction

  function automatic int x_value(input longint word, input int lane);
    longint target;
    int slot;
    target = word;
    while (lane < 0) begin
      lane += LANES;
      target--;
    end
    while (lane >= LANES) begin
      lane -= LANES;
      target++;
    end
    if (target < first_word) return 0;
    slot = int'(target % RING);
    if (!words[slot].seen || !words[slot].valid) return 0;
    return words[slot].x[lane];
  endfunction

  function automatic int amplitude(input bit [1:0] level);
    return 2 * int'(level) - 3;
  endfunction

  // a(k-1) of a sampled lane. Lane 0 takes the DFE's held decision, and on
  // the first valid word after reset or a gap it is left out (0), since its
  // x(k-1) is a zero sample.
  function automatic int previous_amplitude(input word_t word, input int lane);
    if (lane != 0) return amplitude(word.dec[lane-1]);
    if (word.after_gap) return 0;
    return amplitude(word.prior);
  endfunction

  task automatic model_reset();
    for (int slot = 0; slot < RING; slot++) words[slot].seen = 1'b0;
    valid_count = 0;
    last_dec = 2'd0;
    last_valid = 1'b0;
    last_adapt_word = -1000;
    for (int index = 0; index < NCOEF; index++) begin
      active[index] = reset_value(index);
      integ[index]  = longint'(reset_value(index)) <<< FRAC;
      lower_in_force[index] = reset_lower(index);
      upper_in_force[index] = reset_upper(index);
      lower_pending[index] = reset_lower(index);
      upper_pending[index] = reset_upper(index);
    end
    set_count = 0;
    fast_count = 0;
    step_slow = 1'b0;
    step_mu = 0;
    expect_clamp = '0;
    expect_boundary = 1'b0;
    expect_restart = 1'b0;
    expect_adapting = 1'b0;
  endtask

  // One rising edge, with the inputs now driven.
  task automatic model_edge(input longint edge_number);
    word_t word;
    word_t old;
    word_t ahead;
    longint update_word;
    bit update;
    bit update_next;
    bit slow_before;
    bit at_boundary;
    int mu;
    longint next_integ[NCOEF];
    bit [NCOEF-1:0] clamped;
    bit [NCOEF-1:0] clamped_upper;
    longint h1_whole;
    bit h1_idle;

    // word sampled at this edge
    word.seen  = 1'b1;
    word.valid = adc_valid;
    word.adapt = adc_valid && adapt_enable && !adapt_freeze;
    word.phase = valid_count % 16;
    word.level = active[COEF_L];
    word.prior = last_dec;
    word.after_gap = adc_valid && !last_valid;
    last_valid = adc_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      word.x[lane] = int'($signed(adc_data[7*lane+:7]));
      word.dec[lane] = 2'($urandom_range(3, 0));
      word.esign[lane] = (esign_bias == 0) ? 1'($urandom_range(1, 0)) : (esign_bias == 1);
    end
    if (adc_valid) begin
      valid_count++;
      last_dec = word.dec[LANES-1];
    end
    if (word.adapt) last_adapt_word = edge_number;

    // update of the word sampled eleven edges ago
    update_word = edge_number - UPDATE_LATENCY;
    update = 1'b0;
    if (update_word >= first_word) begin
      old = words[int'(update_word%RING)];
      update = old.seen && old.adapt;
    end
    words[int'(edge_number%RING)] = word;

    // the next edge updates the word sampled ten edges ago
    update_next = 1'b0;
    if (edge_number - (UPDATE_LATENCY - 1) >= first_word) begin
      ahead = words[int'((edge_number - (UPDATE_LATENCY - 1)) % RING)];
      update_next = ahead.seen && ahead.adapt;
    end

    // The regressors of the last lanes reach lanes 0 and 1 of the next word.
    if (update && old.phase == 14) phase14_next++;
    if (update && old.phase == 15) begin
      if (x_value(update_word, LANES) != 0 || x_value(update_word, LANES + 1) != 0) phase15_next++;
      else phase15_next_invalid++;
    end

    // c(+1) regresses on x(k-1) while h1 takes no update: h1 masked, or its
    // integrator's whole part equal to one of its limits in force.
    h1_whole = integ[COEF_H1] >>> FRAC;
    h1_idle = mask[COEF_H1] || h1_whole == lower_in_force[COEF_H1] || h1_whole == upper_in_force[COEF_H1];

    mu = step_mu;
    at_boundary = update && (set_count + 1 >= (1 << u_log2));
    clamped = '0;
    clamped_upper = '0;
    for (int index = 0; index < NCOEF; index++) begin
      next_integ[index] = integ[index];
      if (index == MAIN || !update || mask[index]) continue;
      begin
        longint sum;
        longint upper;
        longint lower;
        longint value;
        int shift;
        sum = 0;
        for (int group = 0; group < GROUPS; group++) begin
          int lane;
          int se;
          lane = 16 * group + old.phase;
          se = old.esign[lane] ? -1 : 1;
          if (index == COEF_L) begin
            sum += se * amplitude(old.dec[lane]);
          end else if (index == COEF_H1) begin
            sum += se * previous_amplitude(old, lane);
          end else if (index == COEF_C1 && !h1_idle) begin
            sum += -se * (8 * x_value(update_word, lane - 1) - old.level * previous_amplitude(old, lane));
          end else begin
            sum += -se * x_value(update_word, lane - (index - 2));
          end
        end
        shift = mu + ((index == COEF_L || index == COEF_H1) ? 0 : TAP_SHIFT);
        value = integ[index] + ((sum <<< FRAC) >>> shift);
        upper = longint'(upper_in_force[index]) * (longint'(1) << FRAC) + (longint'(1) << FRAC) - 1;
        lower = longint'(lower_in_force[index]) * (longint'(1) << FRAC);
        if (value > upper) begin
          value = upper;
          clamped[index] = 1'b1;
          clamped_upper[index] = 1'b1;
          clamps_upper++;
          if (upper < lower) clamps_crossed++;
        end
        if (value < lower) begin
          value = lower;
          clamped[index] = 1'b1;
          clamps_lower++;
        end
        next_integ[index] = value;
      end
    end

    // coverage of the update
    if (update && !mask[COEF_C1]) begin
      if (mask[COEF_H1]) c1_plain_updates++;
      else if (h1_idle) c1_plain_at_limit++;
      else c1_residual_updates++;
    end
    if (update && old.after_gap && old.phase == 0 && !mask[COEF_H1]) lane0_cut_updates++;
    if (update) begin
      if (step_slow) slow_updates++;
      else fast_updates++;
      if (|(mask & ~(NCOEF'(1) << MAIN))) masked_updates++;
    end
    if (at_boundary) begin
      hits_u[u_log2]++;
      boundaries_seen++;
    end
    for (int index = 0; index < NCOEF; index++) begin
      if (load[index] && update && index != MAIN && !mask[index]) load_meets_update++;
      if (load[index] && at_boundary && index != MAIN) load_meets_boundary++;
    end

    // integrators and active set; a load wins
    for (int index = 0; index < NCOEF; index++) begin
      if (load[index]) begin
        active[index] = wrap_value(int'(load_value[W*index+:W]), index);
        integ[index]  = longint'(active[index]) <<< FRAC;
        clamped[index] = 1'b0;
      end else if (index != MAIN) begin
        integ[index] = next_integ[index];
        if (at_boundary) active[index] = int'(next_integ[index] >>> FRAC);
      end
    end

    // A commit or coefficient reset loads the written limits and clamps
    // the new set to them.
    if (commit) begin
      for (int index = 0; index < NCOEF; index++) begin
        int value;
        bit moved;
        bit update_clamped;
        update_clamped = clamped[index];
        if (index == MAIN) continue;
        lower_in_force[index] = lower_pending[index];
        upper_in_force[index] = upper_pending[index];
        value = active[index];
        moved = 1'b0;
        if (value > upper_in_force[index]) begin
          value = upper_in_force[index];
          moved = 1'b1;
        end
        if (value < lower_in_force[index]) begin
          value = lower_in_force[index];
          moved = 1'b1;
        end
        if (moved) begin
          active[index] = value;
          integ[index] = longint'(value) <<< FRAC;
          clamped[index] = 1'b1;
          if (coef_reset) commit_clamps_reset++;
          else if (load[index]) commit_clamps_loaded++;
          else if (at_boundary && !mask[index]) begin
            commit_clamps_boundary++;
            if (update_clamped) commit_clamps_after_update++;
            if (clamped_upper[index]) commit_clamps_after_upper++;
          end
          else commit_clamps_held++;
        end else begin
          // A value within the new limits leaves its integrator to be
          // clamped to them as an update would clamp it.
          longint highest;
          longint lowest;
          longint earlier;
          highest = longint'(upper_in_force[index]) * (longint'(1) << FRAC) + (longint'(1) << FRAC) - 1;
          lowest = longint'(lower_in_force[index]) * (longint'(1) << FRAC);
          earlier = integ[index];
          if (integ[index] > highest) integ[index] = highest;
          if (integ[index] < lowest) integ[index] = lowest;
          if (integ[index] != earlier) begin
            clamped[index] = 1'b1;
            if (update && !mask[index]) integ_clamps_updated++;
            else integ_clamps_held++;
          end
        end
      end
      if (load == '0) limit_commits++;
    end

    // counters
    slow_before = (fast_count >= fast_sets);
    if (coef_reset) set_count = 0;
    else if (at_boundary) set_count = 0;
    else if (update) set_count++;
    if (coef_reset || gear_restart) begin
      fast_count = 0;
    end else if (at_boundary && fast_count < fast_sets) begin
      fast_count++;
      if (fast_count == fast_sets) gear_switches++;
    end

    // The gear of the next update is fixed here, with the count and the
    // ADAPT_GEAR fields seen at this edge, before its boundary or restart.
    step_slow = slow_before;
    step_mu = step_slow ? int'(mu_slow) : int'(mu_fast);
    after_slow = (fast_count >= fast_sets);
    if (gear_restart && update) gear_writes_at_update++;
    if (gear_restart && update_next) begin
      gear_writes_ahead++;
      if (slow_before && !after_slow && mu_fast != mu_slow) gear_writes_ahead_flip++;
    end
    if (at_boundary && !coef_reset && !gear_restart && update_next && !slow_before && after_slow &&
        mu_fast != mu_slow)
      boundary_flips++;

    expect_clamp = clamped;
    expect_boundary = at_boundary;
    expect_restart = commit;
    expect_adapting = adapt_enable && !adapt_freeze;
  endtask

  // OUTPUT CHECK, AFTER EACH EDGE
  task automatic check_outputs();
    for (int index = 0; index < NCOEF; index++) begin
      if (coef[W*index+:W] !== W'(active[index]))
        fail($sformatf("coefficient %0d is %0d, expected %0d", index, $signed(coef[W*index+:W]),
                       active[index]));
    end
    if (clamp !== expect_clamp) fail($sformatf("clamp %b, expected %b", clamp, expect_clamp));
    if (boundary !== expect_boundary) fail($sformatf("boundary %b, expected %b", boundary, expect_boundary));
    if (restart !== expect_restart) fail($sformatf("restart %b, expected %b", restart, expect_restart));
    if (adapting !== expect_adapting) fail($sformatf("adapting %b, expected %b", adapting, expect_adapting));
    if (slow_gear !== (fast_count >= fast_sets))
      fail($sformatf("slow gear %b with %0d of %0d fast sets", slow_gear, fast_count, fast_sets));
  endtask

  // GATE CHECK
  // Sampled before each edge: no adaptation word among the last twelve and
  // none now, and no commit, must leave every update-path clock off.
  bit gate_quiet = 1'b0;

  assert property (@(posedge clk) disable iff (!rst_n) gate_quiet |-> !gate_enable)
  else fail("update-path gate open with nothing in flight and no commit");

  // STIMULUS STATE
  int gap = 0;
  int valid_percent = 90;
  int freeze_rate = 200;
  int commit_rate = 60;
  bit dense_commits = 1'b0;
  bit small_steps = 1'b0;  // a gear write for steps below one LSB, so fractions show
  bit pending_gear = 1'b0;
  bit [3:0] next_mu_fast;
  bit [3:0] next_mu_slow;
  bit [15:0] next_fast_sets;

  // Limit slots as the registers drive them, h1 sign-extended from 8 bits.
  task automatic drive_limits();
    for (int index = 0; index < NCOEF; index++) begin
      limit_lower[W*index+:W] = W'(lower_in_force[index]);
      limit_upper[W*index+:W] = W'(upper_in_force[index]);
      next_lower[W*index+:W]  = W'(lower_pending[index]);
      next_upper[W*index+:W]  = W'(upper_pending[index]);
    end
  endtask

  // A LIMIT write: the pending limits change, those in force wait for a commit.
  task automatic random_limits(input int index);
    int low;
    int high;
    int middle;
    middle = (index == COEF_L) ? 128 : (index == COEF_H1) ? 0 : 0;
    case ($urandom_range(5, 0))
      0: begin
        low  = reset_lower(index);
        high = reset_upper(index);
      end
      1: begin  // crossed
        high = middle + int'($urandom_range(40, 0)) - 20;
        low  = high + 1 + int'($urandom_range(10, 0));
      end
      default: begin  // narrow, around the middle of the range
        low  = middle + int'($urandom_range(30, 0)) - 20;
        high = low + int'($urandom_range(12, 0));
      end
    endcase
    lower_pending[index] = wrap_value(low, index);
    upper_pending[index] = wrap_value(high, index);
  endtask

  task automatic new_segment(input int segment);
    int pick;
    pick = segment % 3;
    u_log2 = (pick == 0) ? 3'd0 : (pick == 1) ? 3'd3 : 3'd7;
    if ($urandom_range(3, 0) == 0) u_log2 = 3'($urandom_range(7, 0));
    adapt_enable = ($urandom_range(7, 0) != 0);
    test_en = ($urandom_range(4, 0) == 0);
    esign_bias = $urandom_range(2, 0);
    if ($urandom_range(1, 0) == 0) esign_bias = 0;
    sample_span = ($urandom_range(2, 0) == 0) ? 4 : 64;
    valid_percent = ($urandom_range(3, 0) == 0) ? 60 : 95;
    freeze_rate = ($urandom_range(1, 0) == 0) ? 80 : 400;
    commit_rate = ($urandom_range(1, 0) == 0) ? 30 : 150;
    // Sets of 128 words need long stretches of adaptation words.
    if (u_log2 == 3'd7) begin
      adapt_enable = 1'b1;
      adapt_freeze = 1'b0;
      freeze_rate = 400;
      valid_percent = 95;
    end
    // Now and then commits and limit writes come every few words, so that
    // commits meet boundaries whose updates were clamped.
    dense_commits = ($urandom_range(3, 0) == 0);
    if (dense_commits) begin
      commit_rate = 5;
      u_log2 = 3'd0;
      small_steps = ($urandom_range(1, 0) == 0);
    end
    mask_next = ($urandom_range(2, 0) == 0) ? NCOEF'($urandom()) : '0;
    for (int index = 0; index < NCOEF; index++) random_limits(index);
    if ($urandom_range(2, 0) == 0) begin
      for (int index = 0; index < NCOEF; index++) begin
        lower_pending[index] = reset_lower(index);
        upper_pending[index] = reset_upper(index);
      end
    end
  endtask

  task automatic drive_adc();
    bit valid;
    if (gap > 0) begin
      gap--;
      valid = 1'b0;
    end else if ($urandom_range(99, 0) >= valid_percent) begin
      gap   = $urandom_range(4, 0);
      valid = 1'b0;
    end else begin
      valid = 1'b1;
    end
    adc_valid = valid;
    for (int lane = 0; lane < LANES; lane++)
      adc_data[7*lane+:7] = 7'(int'($urandom_range(2 * sample_span - 1, 0)) - sample_span);
  endtask

  // The DFE registers word n at edge n + 9, so after edge m the port carries
  // word m - 9.
  task automatic drive_dfe();
    longint target;
    word_t word;
    target = cycle - DFE_LATENCY;
    dfe_dec = {(2 * LANES) {1'b0}};
    for (int lane = 0; lane < LANES; lane++) begin
      dfe_dec[2*lane+:2] = 2'($urandom());
      dfe_esign[lane] = 1'($urandom());
    end
    dfe_valid = 1'b0;
    dfe_phase = 4'($urandom());
    dfe_prior = 2'($urandom());
    if (target < first_word) return;
    word = words[int'(target%RING)];
    if (!word.seen) return;
    dfe_phase = 4'(word.phase);
    dfe_prior = word.prior;
    dfe_valid = word.valid;
    if (!word.valid) return;
    for (int lane = 0; lane < LANES; lane++) begin
      dfe_dec[2*lane+:2] = word.dec[lane];
      dfe_esign[lane] = word.esign[lane];
    end
  endtask

  task automatic drive_control();
    bit was_frozen;
    gear_restart = 1'b0;
    load = '0;
    commit = 1'b0;
    coef_reset = 1'b0;
    load_value = {(W * NCOEF) {1'b0}};

    // freeze, counted where it meets a set in progress
    was_frozen = adapt_freeze;
    if ($urandom_range(freeze_rate - 1, 0) == 0) adapt_freeze = ~adapt_freeze;
    if (adapt_enable && set_count > 0 && adapt_freeze && !was_frozen) freeze_rises_mid_set++;
    if (adapt_enable && set_count > 0 && !adapt_freeze && was_frozen) freeze_falls_mid_set++;
    if ($urandom_range(499, 0) == 0) adapt_enable = ~adapt_enable;
    if ($urandom_range(699, 0) == 0) mask_next = NCOEF'($urandom());
    if ($urandom_range(dense_commits ? 3 : 199, 0) == 0) random_limits($urandom_range(NCOEF - 1, 0));
    if ($urandom_range(999, 0) == 0) u_log2 = 3'($urandom_range(7, 0));

    // ADAPT_GEAR write; the new values are seen from the next cycle
    if (small_steps) begin
      small_steps    = 1'b0;
      gear_restart   = 1'b1;
      pending_gear   = 1'b1;
      next_mu_fast   = 4'($urandom_range(9, 6));
      next_mu_slow   = 4'($urandom_range(11, 7));
      next_fast_sets = 16'($urandom_range(12, 1));
    end else if ($urandom_range(299, 0) == 0) begin
      gear_restart   = 1'b1;
      pending_gear   = 1'b1;
      next_mu_fast   = 4'($urandom_range(4, 0));
      next_mu_slow   = 4'($urandom_range(15, 2));
      next_fast_sets = ($urandom_range(3, 0) == 0) ? 16'd0 : 16'($urandom_range(12, 1));
    end

    // commit of random written coefficients, or of limits alone, or a
    // coefficient reset
    if ($urandom_range(commit_rate - 1, 0) == 0) begin
      commit = 1'b1;
      if ($urandom_range(4, 0) != 0) begin
        load = NCOEF'($urandom());
        if (load == '0) load[$urandom_range(NCOEF - 1, 0)] = 1'b1;
      end
      for (int index = 0; index < NCOEF; index++)
        load_value[W*index+:W] = W'(wrap_value(int'($urandom()), index));
    end
    // Now and then, within a set of several words, a commit of limits alone
    // closes around the active value of one coefficient, so that its
    // integrator, which has moved on, lies outside them.
    if (!commit && u_log2 >= 3'd2 && $urandom_range(59, 0) == 0) begin
      int index;
      index = $urandom_range(NCOEF - 1, 0);
      if (index == MAIN) index = COEF_H1;
      lower_pending[index] = active[index];
      upper_pending[index] = active[index];
      commit = 1'b1;
    end
    if ($urandom_range(999, 0) == 0) begin
      commit = 1'b1;
      coef_reset = 1'b1;
      load = '1;
      for (int index = 0; index < NCOEF; index++) load_value[W*index+:W] = W'(reset_value(index));
      coef_resets++;
    end
    drive_limits();
  endtask

  // A gear write lands in its registers at its own edge, like a flop, and so
  // does a mask write.
  always @(posedge clk) begin
    mask <= mask_next;
    if (pending_gear) begin
      mu_fast <= next_mu_fast;
      mu_slow <= next_mu_slow;
      fast_sets <= next_fast_sets;
      pending_gear <= 1'b0;
    end
  end

  task automatic quiet_flag();
    bit word_now;
    word_now = adc_valid && adapt_enable && !adapt_freeze;
    gate_quiet = !word_now && !commit && (cycle + 1 - last_adapt_word > GATE_BOUND);
    if (gate_quiet) quiet_cycles++;
    if (adapt_freeze) begin
      frozen_cycles++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && adapt_freeze && !commit && gate_quiet && gate_enable) frozen_gate_cycles++;
  end

  // RESET IN MID-TRAFFIC
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    adc_valid = 1'b0;
    dfe_valid = 1'b0;
    load = '0;
    commit = 1'b0;
    coef_reset = 1'b0;
    gear_restart = 1'b0;
    gate_quiet = 1'b0;
    model_reset();
    drive_limits();
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;
    first_word = cycle + 1;
  endtask

  int segment = 0;

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    // Reset falls once at time 0, so that two-state simulators see an edge
    // too.
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    test_en = 1'b0;
    adc_data = '0;
    adc_valid = 1'b0;
    adapt_freeze = 1'b0;
    adapt_enable = 1'b1;
    u_log2 = 3'd0;
    mu_fast = 4'd4;
    mu_slow = 4'd8;
    fast_sets = 16'd2048;
    gear_restart = 1'b0;
    mask = '0;
    mask_next = '0;
    limit_lower = '0;
    limit_upper = '0;
    next_lower = '0;
    next_upper = '0;
    commit = 1'b0;
    load = '0;
    load_value = '0;
    coef_reset = 1'b0;
    dfe_dec = '0;
    dfe_esign = '0;
    dfe_valid = 1'b0;
    dfe_phase = 4'd0;
    dfe_prior = 2'd0;
    first_word = 0;
    for (int value = 0; value < 8; value++) hits_u[value] = 0;
    @(negedge clk);
    apply_reset(3);

    // a first gear write so that both gears come early
    gear_restart = 1'b1;
    pending_gear = 1'b1;
    next_mu_fast = 4'd0;
    next_mu_slow = 4'd6;
    next_fast_sets = 16'd4;
    drive_adc();
    drive_dfe();
    quiet_flag();
    model_edge(cycle + 1);

    for (int word = 0; word < WORDS; word++) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_outputs();
      if (word == WORDS / 2) begin
        apply_reset(2 + $urandom_range(3, 0));
      end
      if (word % SEGMENT == 0) begin
        new_segment(segment);
        segment++;
      end
      // an idle stretch in every segment for the gate check
      if (word % SEGMENT == SEGMENT - 80) adapt_enable = 1'b0;
      if (word % SEGMENT == SEGMENT - 1) adapt_enable = 1'b1;
      drive_adc();
      drive_control();
      drive_dfe();
      quiet_flag();
      model_edge(cycle + 1);
    end

    // drain
    repeat (UPDATE_LATENCY + 4) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_outputs();
      adapt_enable = 1'b0;
      adc_valid = 1'b0;
      load = '0;
      commit = 1'b0;
      coef_reset = 1'b0;
      gear_restart = 1'b0;
      drive_dfe();
      quiet_flag();
      model_edge(cycle + 1);
    end

    $display("boundaries %0d (U=1 %0d, U=8 %0d, U=128 %0d); updates fast %0d slow %0d; gear switches %0d",
             boundaries_seen, hits_u[0], hits_u[3], hits_u[7], fast_updates, slow_updates, gear_switches);
    $display("gear writes one edge before an update %0d (%0d flip its gear), at an update %0d",
             gear_writes_ahead, gear_writes_ahead_flip, gear_writes_at_update);
    $display("boundaries one edge before an update that flip its gear %0d", boundary_flips);
    $display("masked updates %0d; clamps upper %0d lower %0d crossed %0d; loads meeting update %0d boundary %0d",
             masked_updates, clamps_upper, clamps_lower, clamps_crossed, load_meets_update,
             load_meets_boundary);
    $display("coefficient resets %0d; freeze rising %0d falling %0d mid-set; quiet cycles %0d",
             coef_resets, freeze_rises_mid_set, freeze_falls_mid_set, quiet_cycles);
    $display("frozen cycles %0d, gate open in %0d of them with nothing in flight", frozen_cycles,
             frozen_gate_cycles);
    $display("commits of limits alone %0d; commit clamps loaded %0d held %0d boundary %0d (%0d after an update clamp, %0d of them upper) reset %0d",
             limit_commits, commit_clamps_loaded, commit_clamps_held, commit_clamps_boundary,
             commit_clamps_after_update, commit_clamps_after_upper, commit_clamps_reset);
    $display("commit clamps of integrators alone: held %0d, updated at the edge %0d", integ_clamps_held,
             integ_clamps_updated);
    $display("updates at phase 14 %0d, at phase 15 with the next word's lanes %0d and with zeros %0d",
             phase14_next, phase15_next, phase15_next_invalid);
    $display("c(+1) updates on the residual %0d, on x(k-1) with h1 masked %0d or at a limit %0d",
             c1_residual_updates, c1_plain_updates, c1_plain_at_limit);
    $display("updates with lane 0 left out after a gap %0d", lane0_cut_updates);
    if (hits_u[0] == 0 || hits_u[3] == 0 || hits_u[7] == 0) fail("a set size was not covered");
    if (fast_updates == 0 || slow_updates == 0 || gear_switches == 0) fail("gears not covered");
    if (gear_writes_ahead_flip == 0 || gear_writes_at_update == 0) fail("gear write next to an update not covered");
    if (boundary_flips == 0) fail("no boundary flipped the gear of the next update");
    if (masked_updates == 0) fail("no masked update");
    if (clamps_upper == 0 || clamps_lower == 0 || clamps_crossed == 0) fail("clamps not covered");
    if (load_meets_update == 0 || load_meets_boundary == 0) fail("no load met an update and a boundary");
    if (coef_resets == 0) fail("no coefficient reset");
    if (freeze_rises_mid_set == 0 || freeze_falls_mid_set == 0) fail("freeze not covered mid-set");
    if (quiet_cycles == 0) fail("the gate was never checked");
    if (limit_commits == 0) fail("no commit of limits alone");
    if (commit_clamps_loaded == 0 || commit_clamps_held == 0 || commit_clamps_boundary == 0 ||
        commit_clamps_after_update == 0)
      fail("commit clamps not covered");
    if (integ_clamps_held == 0 || integ_clamps_updated == 0) fail("commit clamps of integrators not covered");
    if (phase14_next == 0 || phase15_next == 0 || phase15_next_invalid == 0)
      fail("updates at phases 14 and 15 not covered");
    if (c1_residual_updates == 0 || c1_plain_updates == 0 || c1_plain_at_limit == 0)
      fail("c(+1) rules not covered");
    if (lane0_cut_updates == 0) fail("no update left lane 0 out after a gap");
    errors += dut.u_checker.errors;
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, errors);
    $finish;
  end

endmodule

// ASSERTIONS ON THE UNIT
// The phase that selects the sampled lanes at the ADC side must be the DFE's
// phase for the same word, and FAST_SETS may change only after a gear write.
module beq_adapt_checker #(
    parameter int LANES    = 112,
    parameter int FFE_POST = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic        dfe_valid,
    input logic [ 3:0] dfe_phase,
    input logic [ 3:0] phase_q,
    input logic [10:0] flag_q,
    input logic [15:0] fast_sets,
    input logic        gear_restart
);

  int errors = 0;

  assert property (@(posedge clk) disable iff (!rst_n) flag_q[9] |-> dfe_valid && dfe_phase == $past(
      phase_q, 10
  ))
  else begin
    errors++;
    $error("DFE phase %0d differs from the sampled phase of the word", dfe_phase);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$stable(fast_sets) |-> $past(gear_restart))
  else begin
    errors++;
    $error("FAST_SETS changed without a gear write");
  end

endmodule

bind beq_adapt beq_adapt_checker #(
    .LANES   (LANES),
    .FFE_POST(FFE_POST)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .dfe_valid   (dfe_valid),
    .dfe_phase   (dfe_phase),
    .phase_q     (phase_q),
    .flag_q      (flag_q),
    .fast_sets   (fast_sets),
    .gear_restart(gear_restart)
);
