module beq_monitor_tb;

  parameter int LANES = 112;
  parameter int FFE_POST = 5;
  parameter bit SATURATE = 1'b0;  // one long window of large errors instead of the mixed phases

  localparam int NTAPS = FFE_POST + 3;
  localparam int NCOEF = NTAPS + 2;
  localparam int ERR_MAX = 1023;  // |e| saturates here, in quarter y LSBs
  localparam int SAMPLED = LANES / 16;
  localparam int MAIN_TAP = 2;
  localparam int RING = 64;

  // EDGES AFTER THE ADC WORD
  localparam int LAT_DFE = 9;
  localparam int LAT_TAKE = 10;
  localparam int LAT_MSE = 12;
  localparam int LAT_DATA = 42;
  localparam int LAT_DISAGREE = 44;
  localparam int IN_FLIGHT = LAT_DISAGREE - LAT_TAKE;

  localparam longint MSE_MAX = 64'hFFFF_FFFF;
  localparam int SETTLE_MAX = 65535;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 test_en;
  logic                 mon_enable;
  logic [          3:0] win_log2;
  logic [          3:0] period_log2;
  logic [         31:0] mse_threshold;
  logic [         15:0] settle_sets;
  logic [  2*LANES-1:0] dfe_dec;
  logic                 dfe_valid;
  logic [          3:0] dfe_phase;
  logic [          1:0] dfe_prior;
  logic [9*SAMPLED-1:0] dfe_sample_y;
  logic [          9:0] dfe_level;
  logic [         10:0] dfe_isi;
  logic [  2*LANES-1:0] pcs_dec;
  logic                 pcs_valid;
  logic                 pcs_mlsd;
  logic [ 10*NCOEF-1:0] coef;
  logic                 boundary;
  logic                 restart;
  wire  [         31:0] mse;
  wire  [         31:0] disagree;
  wire  [         15:0] windows;
  wire                  settled;
  wire                  settled_event;
  wire                  mse_event;
  wire                  gate_enable;

  always #2 clk = ~clk;

  beq_monitor #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .mon_enable   (mon_enable),
      .win_log2     (win_log2),
      .period_log2  (period_log2),
      .mse_threshold(mse_threshold),
      .settle_sets  (settle_sets),
      .dfe_dec      (dfe_dec),
      .dfe_valid    (dfe_valid),
      .dfe_prior    (dfe_prior),
      .dfe_sample_y (dfe_sample_y),
      .dfe_level    (dfe_level),
      .dfe_isi      (dfe_isi),
      .pcs_dec      (pcs_dec),
      .pcs_valid    (pcs_valid),
      .pcs_mlsd     (pcs_mlsd),
      .coef         (coef),
      .boundary     (boundary),
      .restart      (restart),
      .mse          (mse),
      .disagree     (disagree),
      .windows      (windows),
      .settled      (settled),
      .settled_event(settled_event),
      .mse_event    (mse_event),
      .gate_enable  (gate_enable)
  );

  // ASSERTIONS
  // A closed gate freezes every result.
  property results_hold_while_gated;
    @(posedge clk) disable iff (!rst_n) !gate_enable && !test_en |=> $stable(
        mse
    ) && $stable(
        disagree
    ) && $stable(
        windows
    ) && $stable(
        settled
    );
  endproperty
  assert property (results_hold_while_gated);
  assert property (@(posedge clk) disable iff (!rst_n) settled_event |-> settled);
  assert property (@(posedge clk) disable iff (!rst_n) mse_event |-> windows != $past(windows));

  string test_name = "beq_monitor";
  int errors = 0;
  int edge_count = 0;

  function automatic int slot(input int number);
    return ((number % RING) + RING) % RING;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("edge %0d: %s", edge_count, message);
  endtask

  // WORDS
  // Word n is driven on the DFE port after edge n+9 and on the data port
  // after edge n+42. Its data port decisions are kept with it.
  typedef struct {
    bit valid;
    int level;
    int isi;
    int phase;
    int prior;
    int dec[LANES];
    int y[SAMPLED];
    int pcs[LANES];
  } word_t;

  word_t words[RING];
  int valid_words = 0;
  int last_decision = 0;

  function automatic int clamp_y(input int value);
    if (value > 255) return 255;
    if (value < -256) return -256;
    return value;
  endfunction

  function automatic int amplitude(input int index);
    return 2 * index - 3;
  endfunction

  function automatic longint square_sum(input word_t word);
    longint total = 0;
    for (int group = 0; group < SAMPLED; group++) begin
      int lane = 16 * group + word.phase;
      int earlier = (lane == 0) ? word.prior : word.dec[lane-1];
      int e = 4 * word.y[group] - word.isi * amplitude(
          earlier
      ) - word.level * amplitude(
          word.dec[lane]
      );
      int magnitude = (e < 0) ? -e : e;
      if (magnitude > ERR_MAX) magnitude = ERR_MAX;
      total += magnitude * magnitude;
    end
    return total;
  endfunction

  function automatic int mismatches(input word_t word);
    int count = 0;
    for (int group = 0; group < SAMPLED; group++) begin
      int lane = 16 * group + word.phase;
      if (word.pcs[lane] != word.dec[lane]) count++;
    end
    return count;
  endfunction

  // DFE PORT SOURCE
  int gap_words = 0;
  bit large_errors = SATURATE;

  task automatic drive_dfe(input int number);
    word_t word;
    bit valid;
    if (gap_words > 0) begin
      gap_words--;
      valid = 1'b0;
    end else if ($urandom_range(15, 0) == 0) begin
      gap_words = $urandom_range(4, 0);
      valid = 1'b0;
    end else begin
      valid = 1'b1;
    end
    // The DFE port carries no valid word while the block is in reset.
    if (!rst_n) valid = 1'b0;
    word.valid = valid;
    word.phase = valid_words % 16;
    word.prior = last_decision;
    if (large_errors) begin
      word.level = 1023;
      word.isi   = 1015;
    end else begin
      word.level = (($urandom_range(3, 0) == 0) ? $urandom_range(1023, 0) : $urandom_range(240, 0));
      word.isi   = int'($urandom_range(2038, 0)) - 1023;
      if ($urandom_range(1, 0) == 0)
        word.isi = (word.level * (int'($urandom_range(255, 0)) - 128) + 64) >>> 7;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      word.dec[lane] = large_errors ? 3 : int'($urandom_range(3, 0));
      word.pcs[lane] = word.dec[lane];
    end
    for (int group = 0; group < SAMPLED; group++) begin
      int lane = 16 * group + word.phase;
      int earlier = (lane == 0) ? word.prior : word.dec[lane-1];
      if (large_errors) begin
        word.y[group] = int'($urandom_range(511, 0)) - 256;
      end else if ($urandom_range(1, 0) == 0) begin
        word.y[group] = clamp_y(
            (word.level * amplitude(
                word.dec[lane]
            ) + word.isi * amplitude(
                earlier
            )) / 4 + int'($urandom_range(
                60, 0)) - 30
        );
      end else begin
        word.y[group] = int'($urandom_range(511, 0)) - 256;
      end
    end
    if (valid) begin
      valid_words++;
      last_decision = word.dec[LANES-1];
    end
    words[slot(number)] = word;

    for (int lane = 0; lane < LANES; lane++) dfe_dec[2*lane+:2] = word.dec[lane][1:0];
    for (int group = 0; group < SAMPLED; group++) dfe_sample_y[9*group+:9] = word.y[group][8:0];
    dfe_valid = valid;
    dfe_phase = word.phase[3:0];
    dfe_prior = word.prior[1:0];
    dfe_level = word.level[9:0];
    dfe_isi   = word.isi[10:0];
  endtask

  // DATA PORT SOURCE
  // MLSD periods carry the word with some lanes changed, sometimes with the
  // valid low as in a switch. DFE periods carry other data.
  bit pcs_from_mlsd = 1'b1;
  int pcs_blank = 0;

  task automatic drive_pcs(input int number, input bit known);
    if ($urandom_range(63, 0) == 0) pcs_from_mlsd = ~pcs_from_mlsd;
    if (pcs_blank > 0) pcs_blank--;
    else if ($urandom_range(63, 0) == 0) pcs_blank = $urandom_range(8, 1);
    pcs_mlsd = pcs_from_mlsd;
    if (pcs_from_mlsd && known) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ($urandom_range(5, 0) == 0) words[slot(number)].pcs[lane] = $urandom_range(3, 0);
        pcs_dec[2*lane+:2] = words[slot(number)].pcs[lane][1:0];
      end
      pcs_valid = words[slot(number)].valid && pcs_blank == 0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        pcs_dec[2*lane+:2] = 2'($urandom_range(3, 0));
        if (known) words[slot(number)].pcs[lane] = pcs_dec[2*lane+:2];
      end
      pcs_valid = $urandom_range(1, 0);
    end
  endtask

  // ADAPTATION SOURCE
  // Coefficients move at a boundary or restart, in the cycle the pulse is high.
  int active[NCOEF];
  // Settle modes
  localparam int SETTLE_SMALL = 0;  // moves of one now and then
  localparam int SETTLE_MIXED = 1;  // moves of one, two and random jumps
  localparam int SETTLE_NONE = 2;  // no pulses
  localparam int SETTLE_STILL = 3;  // a boundary every edge and no move
  localparam int SETTLE_EDGES = 4;  // jumps between the ends of each format

  int settle_mode = SETTLE_SMALL;

  function automatic int reset_value(input int index);
    if (index == MAIN_TAP) return 256;
    if (index == NTAPS) return 128;
    return 0;
  endfunction

  // L is unsigned 10 bits, the taps signed 10 bits and h1 signed 8 bits,
  // sign-extended in its slot.
  function automatic int wrap_coef(input int index, input int value);
    if (index == NTAPS) return value & 1023;
    if (index == NTAPS + 1) return ((value + 128) & 255) - 128;
    return ((value + 512) & 1023) - 512;
  endfunction

  task automatic drive_adaptation();
    bit pulse_boundary;
    bit pulse_restart;
    pulse_boundary = settle_mode == SETTLE_STILL ||
        (settle_mode != SETTLE_NONE && $urandom_range(7, 0) == 0);
    pulse_restart = (settle_mode != SETTLE_NONE && settle_mode != SETTLE_STILL) &&
        $urandom_range(63, 0) == 0;
    if (pulse_restart && $urandom_range(3, 0) == 0) pulse_boundary = 1'b1;
    boundary = pulse_boundary;
    restart  = pulse_restart;
    if (pulse_boundary || pulse_restart) begin
      for (int index = 0; index < NCOEF; index++) begin
        int move = 0;
        if (settle_mode == SETTLE_MIXED) begin
          case ($urandom_range(
              15, 0
          ))
            0: move = 2;
            1: move = -2;
            2: move = int'($urandom_range(1023, 0));
            3, 4, 5: move = int'($urandom_range(2, 0)) - 1;
            default: move = 0;
          endcase
        end else if (settle_mode == SETTLE_SMALL && $urandom_range(7, 0) == 0) begin
          move = int'($urandom_range(2, 0)) - 1;
        end
        // The main tap moves freely, because it never counts.
        if (index == MAIN_TAP && $urandom_range(3, 0) == 0) move = int'($urandom_range(1023, 0));
        active[index] = wrap_coef(index, active[index] + move);
        // Steps of one in one format are steps of 1023 in the other.
        if (settle_mode == SETTLE_EDGES && index != MAIN_TAP && $urandom_range(3, 0) == 0) begin
          int ends[4] = (index == NTAPS) ? '{0, 1023, 511, 512} :
              (index == NTAPS + 1) ? '{127, -128, -1, 0} : '{511, -512, -1, 0};
          active[index] = ends[$urandom_range(3, 0)];
        end
      end
    end
    for (int index = 0; index < NCOEF; index++) coef[10*index+:10] = active[index][9:0];
  endtask

  // REFERENCE
  // The rules of the specification, applied edge by edge to the inputs that
  // the edge samples.
  typedef struct {
    bit window;
    bit first;
    bit last;
    int number;
  } take_t;

  take_t  taken                [ RING];
  longint mse_pending          [ RING];
  bit     mse_due              [ RING];
  longint disagree_pending     [ RING];
  bit     disagree_due         [ RING];

  int     count;
  longint window_sum;
  longint disagree_sum;
  bit     window_open;
  int     reference            [NCOEF];
  int     settle_count;
  bit     expect_settled;
  longint expect_mse;
  longint expect_disagree;
  int     expect_windows;
  bit     expect_mse_event;
  bit     expect_settled_event;

  // Coverage of the cases the bench must reach
  int     seen_windows = 0;
  int     seen_events = 0;
  int     seen_quiet = 0;
  int     seen_equal = 0;
  int     seen_saturated = 0;
  int     seen_disagree = 0;
  int     seen_settles = 0;
  int     seen_aborted = 0;
  int     seen_both = 0;
  int     seen_gated_off = 0;
  int     seen_settle_max = 0;
  bit     seen_win             [   16];

  task automatic reset_reference();
    count = 0;
    window_sum = 0;
    disagree_sum = 0;
    window_open = 1'b0;
    settle_count = 0;
    expect_settled = 1'b0;
    expect_mse = 0;
    expect_disagree = 0;
    expect_windows = 0;
    expect_mse_event = 1'b0;
    expect_settled_event = 1'b0;
    for (int entry = 0; entry < RING; entry++) begin
      taken[entry] = '{default: 0};
      mse_due[entry] = 1'b0;
      disagree_due[entry] = 1'b0;
    end
    for (int index = 0; index < NCOEF; index++) reference[index] = reset_value(index);
  endtask

  function automatic bit near(input int value, input int base);
    int difference = value - base;
    return difference >= -1 && difference <= 1;
  endfunction

  task automatic step_reference(input int at);
    int span;
    int position;
    take_t take;
    expect_mse_event = 1'b0;
    expect_settled_event = 1'b0;

    // Results due at this edge
    if (mse_due[slot(at)]) begin
      mse_due[slot(at)] = 1'b0;
      expect_mse = mse_pending[slot(at)];
      expect_windows = (expect_windows + 1) % 65536;
      expect_mse_event = expect_mse > longint'(mse_threshold);
      seen_windows++;
      if (expect_mse_event) seen_events++;
      else seen_quiet++;
      if (expect_mse == longint'(mse_threshold)) seen_equal++;
      if (expect_mse == MSE_MAX) seen_saturated++;
    end
    if (disagree_due[slot(at)]) begin
      disagree_due[slot(at)] = 1'b0;
      expect_disagree = disagree_pending[slot(at)];
      if (expect_disagree != 0) seen_disagree++;
    end

    // Data port word of a window word taken 32 edges ago
    take = taken[slot(at-(LAT_DATA+1-LAT_TAKE))];
    if (take.window) begin
      int found = 0;
      if (pcs_valid && pcs_mlsd) found = mismatches(words[slot(take.number)]);
      if (take.first) disagree_sum = 0;
      disagree_sum += found;
      if (take.last) begin
        disagree_pending[slot(at+1)] = disagree_sum;
        disagree_due[slot(at+1)] = 1'b1;
      end
    end

    // Monitor takes word at - 10
    take = '{default: 0};
    take.number = at - LAT_TAKE;
    if (!mon_enable) begin
      if (window_open) seen_aborted++;
      window_open = 1'b0;
      count = 0;
    end else if (dfe_valid) begin
      span = (period_log2 > win_log2) ? period_log2 : win_log2;
      position = count % (1 << span);
      count++;
      if (position < (1 << win_log2)) begin
        take.window = 1'b1;
        take.first = position == 0;
        take.last = position == (1 << win_log2) - 1;
        seen_win[win_log2] = 1'b1;
        if (take.first) window_sum = 0;
        window_sum += square_sum(words[slot(take.number)]);
        if (window_sum > MSE_MAX) window_sum = MSE_MAX;
        window_open = !take.last;
        if (take.last) begin
          mse_pending[slot(at+LAT_MSE-LAT_TAKE)] = window_sum;
          mse_due[slot(at+LAT_MSE-LAT_TAKE)] = 1'b1;
        end
      end
    end
    taken[slot(at)] = take;

    // Settle rules, a restart first
    if (restart) begin
      if (boundary) seen_both++;
      for (int index = 0; index < NCOEF; index++) reference[index] = active[index];
      settle_count   = 0;
      expect_settled = 1'b0;
    end else if (boundary) begin
      bit still = 1'b1;
      for (int index = 0; index < NCOEF; index++)
      if (index != MAIN_TAP && !near(active[index], reference[index])) still = 1'b0;
      if (still) begin
        if (settle_count < SETTLE_MAX) settle_count++;
        if (settle_count == SETTLE_MAX) seen_settle_max++;
        if (settle_count >= settle_sets && !expect_settled) begin
          expect_settled = 1'b1;
          expect_settled_event = 1'b1;
          seen_settles++;
        end
      end else begin
        for (int index = 0; index < NCOEF; index++) reference[index] = active[index];
        settle_count   = 0;
        expect_settled = 1'b0;
      end
    end
  endtask

  // Gate of the next edge, from the inputs now driven
  function automatic bit expect_gate(input int at);
    int span = (period_log2 > win_log2) ? period_log2 : win_log2;
    bit open = boundary || restart;
    if (mon_enable && dfe_valid && (count % (1 << span)) < (1 << win_log2)) open = 1'b1;
    for (int back = 0; back < IN_FLIGHT; back++) if (taken[slot(at-back)].window) open = 1'b1;
    return open;
  endfunction

  // OUTPUT CHECK
  task automatic check_outputs();
    if (mse !== expect_mse[31:0]) fail($sformatf("mse %0d, expected %0d", mse, expect_mse));
    if (disagree !== expect_disagree[31:0])
      fail($sformatf("disagree %0d, expected %0d", disagree, expect_disagree));
    if (windows !== expect_windows[15:0])
      fail($sformatf("windows %0d, expected %0d", windows, expect_windows));
    if (settled !== expect_settled)
      fail($sformatf("settled %b, expected %b", settled, expect_settled));
    if (settled_event !== expect_settled_event)
      fail($sformatf("settled_event %b, expected %b", settled_event, expect_settled_event));
    if (mse_event !== expect_mse_event)
      fail($sformatf("mse_event %b, expected %b", mse_event, expect_mse_event));
  endtask

  // CONTROL SOURCE
  bit toggle_enable = 1'b0;
  int threshold_hold = 0;

  task automatic drive_control(input int at);
    if (toggle_enable && $urandom_range(47, 0) == 0) mon_enable = ~mon_enable;
    if (threshold_hold > 0) begin
      threshold_hold--;
    end else if (mse_due[slot(at+2)] && $urandom_range(1, 0) == 0) begin
      // Place the threshold at the sum about to load, or next to it.
      mse_threshold  = 32'(mse_pending[slot(at+2)] + int'($urandom_range(2, 0)) - 1);
      threshold_hold = 2;
    end else if ($urandom_range(15, 0) == 0) begin
      case ($urandom_range(
          3, 0
      ))
        0: mse_threshold = '0;
        1: mse_threshold = '1;
        default: mse_threshold = $urandom() >> $urandom_range(31, 0);
      endcase
    end
    if ($urandom_range(63, 0) == 0) settle_sets = 16'($urandom_range(5, 0));
  endtask

  // ONE EDGE
  // The reference takes the inputs driven earlier the edge, then the bench
  // drives the next ones and checks the gate enable they give.
  bit in_reset = 1'b0;
  int reset_edge = 0;

  task automatic cycle();
    @(posedge clk);
    edge_count++;
    #1;
    if (!in_reset) step_reference(edge_count);
    check_outputs();
    drive_dfe(edge_count - LAT_DFE);
    drive_pcs(edge_count - LAT_DATA, edge_count - LAT_DATA > reset_edge);
    drive_adaptation();
    drive_control(edge_count);
    #1;
    if (!in_reset) begin
      bit open = expect_gate(edge_count);
      if (gate_enable !== open) fail($sformatf("gate_enable %b, expected %b", gate_enable, open));
    end
  endtask

  task automatic run(input int edges);
    repeat (edges) cycle();
  endtask

  task automatic configure(input int window, input int period);
    mon_enable = 1'b0;
    run(3);
    win_log2 = 4'(window);
    period_log2 = 4'(period);
    run(2);
    mon_enable = 1'b1;
  endtask

  // Monitor off with no pulses: once the words in flight are out, the gate stays shut.
  task automatic drain(input int edges);
    mon_enable  = 1'b0;
    settle_mode = SETTLE_NONE;
    run(IN_FLIGHT + 2);
    repeat (edges) begin
      cycle();
      if (gate_enable !== 1'b0) fail("gate open with the monitor off and drained");
      seen_gated_off++;
    end
    settle_mode = SETTLE_SMALL;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_reference();
    valid_words   = 0;
    last_decision = 0;
    for (int index = 0; index < NCOEF; index++) active[index] = reset_value(index);
    run(3);
    rst_n = 1'b1;
    in_reset = 1'b0;
    reset_edge = edge_count - LAT_DFE;
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    // Reset falls once at time 0, so that two-state simulators see an edge
    // too.
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    in_reset = 1'b1;
    test_en = 1'b0;
    mon_enable = 1'b0;
    win_log2 = 4'd10;
    period_log2 = 4'd10;
    mse_threshold = '1;
    settle_sets = 16'd2;
    boundary = 1'b0;
    restart = 1'b0;
    pcs_valid = 1'b0;
    pcs_mlsd = 1'b0;
    pcs_dec = '0;
    for (int index = 0; index < NCOEF; index++) active[index] = reset_value(index);
    for (int index = 0; index < NCOEF; index++) coef[10*index+:10] = active[index][9:0];
    reset_reference();
    for (int entry = 0; entry < RING; entry++) words[entry].valid = 1'b0;
    apply_reset();

    if (SATURATE) begin
      // Errors saturate at 1023, so a window of 2^14 words passes 2^32 at
      // every lane count. A boundary every edge without a move reaches the
      // settle count's maximum.
      settle_sets = 16'hFFFF;
      settle_mode = SETTLE_STILL;
      configure(14, 14);
      run(4 * (1 << 14) + 2000);
      settle_mode  = SETTLE_SMALL;
      large_errors = 1'b0;
      configure(0, 2);
      run(400);
      drain(40);
    end else begin
      settle_mode = SETTLE_SMALL;
      configure(0, 3);
      run(400);
      configure(1, 0);
      run(400);
      settle_mode = SETTLE_MIXED;
      configure(10, 10);
      run(2 * 1024 + 700);
      drain(30);
      configure(2, 4);
      toggle_enable = 1'b1;
      run(800);
      test_en = 1'b1;
      configure(3, 2);
      run(500);
      settle_mode = SETTLE_EDGES;
      run(2000);
      test_en = 1'b0;
      toggle_enable = 1'b0;
      settle_mode = SETTLE_SMALL;
      configure(1, 1);
      run(300);
      apply_reset();
      configure(1, 1);
      run(300);
      for (int round = 0; round < 12; round++) begin
        configure($urandom_range(3, 0), $urandom_range(4, 0));
        settle_mode = ($urandom_range(2, 0) == 0) ? SETTLE_EDGES :
            $urandom_range(SETTLE_MIXED, SETTLE_SMALL);
        run(100);
      end
      drain(50);
    end

    $display("windows %0d (above %0d, not above %0d, equal %0d, saturated %0d), disagreeing %0d",
             seen_windows, seen_events, seen_quiet, seen_equal, seen_saturated, seen_disagree);
    $display(
        "settles %0d, restart with boundary %0d, aborted windows %0d, gated-off cycles %0d, settle maximum %0d",
        seen_settles, seen_both, seen_aborted, seen_gated_off, seen_settle_max);
    if (SATURATE) begin
      if (seen_saturated == 0) fail("no saturated window");
      if (seen_settle_max == 0) fail("settle count never at its maximum");
    end else begin
      if (!seen_win[0] || !seen_win[1] || !seen_win[10]) fail("W of 0, 1 or 10 not run");
      if (seen_quiet == 0 || seen_equal == 0) fail("no window at or below the threshold");
      if (seen_disagree == 0) fail("no window with a disagreement");
      if (seen_aborted == 0) fail("EN never fell inside a window");
      if (seen_both == 0) fail("restart never met a boundary");
    end
    if (seen_events == 0 || seen_settles == 0 || seen_gated_off == 0) fail("too few cases reached");
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED: %0d errors", test_name, errors);
    $finish;
  end

endmodule
