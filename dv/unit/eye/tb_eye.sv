module tb_eye;

  parameter int BG_MONITOR = 1;

  localparam int LANES = 112;
  localparam int GROUPS = 14;
  localparam int GROUP_LANES = 8;
  localparam int GAP = 8;
  localparam int STEPS = 7;
  localparam int CLOSED_OFFSET = 4;
  localparam longint FIG_MAX = (64'd1 << 24) - 1;
  localparam int TREE_CHECK_CYCLES = 6000;

  // SOURCE KINDS
  localparam int SRC_RANDOM = 0;  // random levels and error bits
  localparam int SRC_LEVELS = 1;  // level centre plus noise, sliced at the code
  localparam int SRC_DIRECTED = 2;  // one group, outliers at the dwell boundaries
  localparam int SRC_CONSTANT = 3;  // one fixed sample value per level

  logic         clk = 1'b0;
  logic         rst_n;
  logic         test_en;
  logic [223:0] afe_dec;
  logic [111:0] afe_err;
  logic         win_start;
  logic         win_abort;
  logic         bg_mode;
  logic [  4:0] cfg_exp_n;
  logic [  1:0] cfg_dwell_scale;
  logic [  7:0] cfg_settle;
  logic [ 13:0] cfg_lane_mask;
  wire          win_busy;
  wire          win_done;
  wire  [  6:0] dac_code;
  wire  [ 23:0] heights;
  wire  [  7:0] min_height;
  wire  [  1:0] worst_eye;
  wire  [ 23:0] closed_fig;
  wire  [ 41:0] edges;
  wire  [ 13:0] group_enable;

  always #1 clk = ~clk;

  blt_eye_monitor #(
      .BG_MONITOR(BG_MONITOR)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .afe_dec        (afe_dec),
      .afe_err        (afe_err),
      .win_start      (win_start),
      .win_abort      (win_abort),
      .bg_mode        (bg_mode),
      .cfg_exp_n      (cfg_exp_n),
      .cfg_dwell_scale(cfg_dwell_scale),
      .cfg_settle     (cfg_settle),
      .cfg_lane_mask  (cfg_lane_mask),
      .win_busy       (win_busy),
      .win_done       (win_done),
      .dac_code       (dac_code),
      .heights        (heights),
      .min_height     (min_height),
      .worst_eye      (worst_eye),
      .closed_fig     (closed_fig),
      .edges          (edges),
      .group_enable   (group_enable)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // ADDER TREES ON THEIR OWN
  // Each has three registered levels; odd leftovers appear at 13, 7, 5 and 3 nodes.
  localparam int TREE_LATENCY = 3;

  logic   [13*3-1:0] tree13_in = '0;
  wire    [     6:0] tree13_sum;
  logic   [ 5*4-1:0] tree5_in = '0;
  wire    [     6:0] tree5_sum;
  logic   [   111:0] tree112_in = '0;
  wire    [     7:0] tree112_sum;
  longint            tree_history    [3][8];  // input sums by cycle modulo 8
  int                tree_checks = 0;
  int                tree_cycle = 0;

  blt_adder_tree #(
      .INPUTS    (13),
      .IN_W      (3),
      .LEVELS    (4),
      .REG_LEVELS(32'b1011),
      .OUT_W     (7)
  ) u_tree13 (
      .clk   (clk),
      .in_bus(tree13_in),
      .sum   (tree13_sum)
  );

  blt_adder_tree #(
      .INPUTS    (5),
      .IN_W      (4),
      .LEVELS    (3),
      .REG_LEVELS(32'b111),
      .OUT_W     (7)
  ) u_tree5 (
      .clk   (clk),
      .in_bus(tree5_in),
      .sum   (tree5_sum)
  );

  blt_adder_tree #(
      .INPUTS    (112),
      .IN_W      (1),
      .LEVELS    (7),
      .REG_LEVELS(32'b1010100),
      .OUT_W     (8)
  ) u_tree112 (
      .clk   (clk),
      .in_bus(tree112_in),
      .sum   (tree112_sum)
  );

  function automatic longint field_sum(input logic [1023:0] bus, input int count, input int width);
    longint total = 0;
    for (int i = 0; i < count; i++) total += (bus >> (i * width)) & ((1 << width) - 1);
    return total;
  endfunction

  task automatic tree_compare(input int index, input longint input_sum, input longint seen,
                              input string name);
    tree_history[index][tree_cycle%8] = input_sum;
    if (tree_cycle >= TREE_LATENCY) begin
      tree_checks++;
      if (seen !== tree_history[index][(tree_cycle-TREE_LATENCY)%8])
        fail($sformatf(
             "%s tree sum %0d, expected %0d",
             name,
             seen,
             tree_history[index][(tree_cycle-TREE_LATENCY)%8]
             ));
    end
  endtask

  always @(posedge clk) begin
    if (tree_cycle < TREE_CHECK_CYCLES) begin
      tree_compare(0, field_sum(1024'(tree13_in), 13, 3), longint'(tree13_sum), "13-input");
      tree_compare(1, field_sum(1024'(tree5_in), 5, 4), longint'(tree5_sum), "5-input");
      tree_compare(2, field_sum(1024'(tree112_in), 112, 1), longint'(tree112_sum), "112-input");
      tree13_in <= {$urandom, $urandom};
      tree5_in  <= $urandom;
      // sparse, dense and all-ones words in turn
      case (tree_cycle % 3)
        0:
        tree112_in <= {$urandom, $urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom, $urandom};
        1: tree112_in <= {$urandom, $urandom, $urandom, $urandom};
        default:
        tree112_in <= (tree_cycle % 7 == 2) ? {112{1'b1}} :
            ~({$urandom, $urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom, $urandom});
      endcase
      tree_cycle++;
    end
  end

  // REFERENCE WINDOW
  // The window is replayed from what is seen at the ports, in ticks (every
  // cycle, or the strobe cycle in background mode). Dwell i owns ticks
  // i*P to i*P + P - 1, P = settle + D + 8; its code is on dac_code in all of
  // them, and the port words of ticks settle + 1 to settle + D are counted,
  // i.e. the words the front end sampled from the dwell's settle-th cycle on.
  int            slot_count;
  bit            ref_busy;
  bit            ref_bg;
  int            ref_n;
  int            ref_settle;
  int            ref_length;
  int            ref_period;
  logic   [13:0] ref_mask;
  int            ref_tick;
  int            ref_phase;  // 0 search, 1 closed upper, 2 closed lower
  int            ref_edge;
  int            ref_step;
  int            ref_code;
  int            ref_worst;
  int            ref_upper                                                     [     3];
  int            ref_lower                                                     [     3];
  longint        ref_count;
  longint        ref_hits;
  longint        ref_saved;
  longint        ref_start_cycle;
  longint        done_due = -1;
  int            tree_ticks;

  int            expect_heights                                                [     3];
  int            expect_min;
  int            expect_worst;
  longint        expect_closed;

  // measurement over the window
  longint        window_cycles;
  longint        group_active                                                  [GROUPS];
  longint        tree_active;
  int            masked_rises = 0;
  logic   [13:0] previous_enable = '0;

  int            dwells_checked = 0;
  int            windows_checked = 0;
  int            closed_windows = 0;
  int            clamped_above = 0;  // closed windows with u + 4 above 63
  int            clamped_below = 0;  // closed windows with l - 4 below -64
  int            background_windows = 0;

  // aborts
  bit            hold_valid = 1'b0;  // code and results must keep their values
  logic   [ 6:0] hold_code;
  logic   [99:0] hold_results;
  int            aborts_in_flight = 0;
  int            aborts_counting = 0;
  int            aborts_tree = 0;
  int            aborts_publish = 0;
  int            aborts_background = 0;
  int            aborts_with_start = 0;

  function automatic int eye_height(input int upper, input int lower);
    return (upper - lower < 0) ? 0 : upper - lower;
  endfunction

  function automatic int clamp_code(input int code);
    return (code > 63) ? 63 : (code < -64) ? -64 : code;
  endfunction

  task automatic start_reference();
    int n;
    n = int'(cfg_exp_n);
    if (n < 10) n = 10;
    if (n > 20) n = 20;
    ref_busy = 1'b1;
    ref_bg = bg_mode && (BG_MONITOR == 1);
    ref_n = n;
    ref_settle = int'(cfg_settle);
    ref_length = 1 << (n - 1 + int'(cfg_dwell_scale));
    ref_period = ref_settle + ref_length + GAP;
    ref_mask = cfg_lane_mask;
    ref_tick = 0;
    ref_phase = 0;
    ref_edge = 0;
    ref_step = STEPS - 1;
    ref_code = -64 + (1 << ref_step);
    for (int k = 0; k < 3; k++) begin
      ref_upper[k] = -64;
      ref_lower[k] = 63;
    end
    ref_count = 0;
    ref_hits = 0;
    tree_ticks = 0;
    ref_start_cycle = cycle + 1;
    hold_valid = 1'b0;
    slot_count = -1;  // 0 in the first cycle of the window
    window_cycles = 0;
    tree_active = 0;
    for (int g = 0; g < GROUPS; g++) group_active[g] = 0;
  endtask

  // Counts of the last word, reused while the word and the class repeat.
  logic [223:0] cache_dec = 'x;
  logic [111:0] cache_err = 'x;
  int           cache_level = -1;
  int           cache_hit_err = -1;
  logic [ 13:0] cache_mask = 'x;
  int           cache_count;
  int           cache_hits;

  task automatic count_word();
    int level;
    int hit_err;
    case (ref_phase)
      0: begin
        level   = (ref_edge & 1) ? (ref_edge >> 1) : (ref_edge >> 1) + 1;
        hit_err = ref_edge & 1;
      end
      1: begin
        level   = ref_worst + 1;
        hit_err = 0;
      end
      default: begin
        level   = ref_worst;
        hit_err = 1;
      end
    endcase
    if (afe_dec !== cache_dec || afe_err !== cache_err || level != cache_level ||
        hit_err != cache_hit_err || ref_mask !== cache_mask) begin
      cache_dec = afe_dec;
      cache_err = afe_err;
      cache_level = level;
      cache_hit_err = hit_err;
      cache_mask = ref_mask;
      cache_count = 0;
      cache_hits = 0;
      for (int g = 0; g < GROUPS; g++) begin
        if (ref_mask[g]) begin
          for (int l = g * GROUP_LANES; l < (g + 1) * GROUP_LANES; l++) begin
            if (int'(afe_dec[2*l+:2]) == level) begin
              cache_count++;
              if (int'(afe_err[l]) == hit_err) cache_hits++;
            end
          end
        end
      end
    end
    ref_count += cache_count;
    ref_hits += cache_hits;
  endtask

  task automatic finish_reference();
    ref_busy = 1'b0;
    done_due = cycle + 2;
  endtask

  task automatic end_dwell();
    bit above;
    int eye;
    bit lower;
    dwells_checked++;
    if (dut.class_acc_q !== ref_count[28:0] || dut.hit_acc_q !== ref_hits[28:0])
      fail($sformatf(
           "dwell counts class %0d hits %0d, expected %0d %0d",
           dut.class_acc_q,
           dut.hit_acc_q,
           ref_count,
           ref_hits
           ));
    if (tree_ticks < ref_length || tree_ticks > ref_length + 4)
      fail($sformatf("tree clocked in %0d ticks of a %0d-tick dwell", tree_ticks, ref_length));
    tree_ticks = 0;
    above = (ref_hits << ref_n) > ref_count;
    case (ref_phase)
      0: begin
        eye   = ref_edge >> 1;
        lower = ref_edge & 1;
        if (!above) begin
          if (lower) ref_lower[eye] = ref_code;
          else ref_upper[eye] = ref_code;
        end
        if (ref_step > 0) begin
          ref_step--;
          ref_code = lower ? ref_lower[eye] - (1 << ref_step) : ref_upper[eye] + (1 << ref_step);
        end else if (ref_edge < 5) begin
          ref_edge++;
          ref_step = STEPS - 1;
          ref_code = (ref_edge & 1) ? 63 - (1 << ref_step) : -64 + (1 << ref_step);
        end else begin
          for (int k = 0; k < 3; k++) expect_heights[k] = eye_height(ref_upper[k], ref_lower[k]);
          expect_min   = expect_heights[0];
          expect_worst = 0;
          for (int k = 1; k < 3; k++) begin
            if (expect_heights[k] < expect_min) begin
              expect_min   = expect_heights[k];
              expect_worst = k;
            end
          end
          if (expect_min == 0) begin
            ref_phase = 1;
            ref_worst = expect_worst;
            ref_code  = clamp_code(ref_upper[ref_worst] + CLOSED_OFFSET);
            if (ref_upper[ref_worst] + CLOSED_OFFSET > 63) clamped_above++;
          end else begin
            expect_closed = 0;
            finish_reference();
          end
        end
      end
      1: begin
        ref_saved = ref_hits;
        ref_phase = 2;
        ref_code  = clamp_code(ref_lower[ref_worst] - CLOSED_OFFSET);
        if (ref_lower[ref_worst] - CLOSED_OFFSET < -64) clamped_below++;
      end
      default: begin
        expect_closed = ref_saved + ref_hits;
        if (expect_closed > FIG_MAX) expect_closed = FIG_MAX;
        closed_windows++;
        finish_reference();
      end
    endcase
    ref_count = 0;
    ref_hits  = 0;
  endtask

  task automatic check_results();
    logic [41:0] expect_edges;
    for (int k = 0; k < 3; k++) begin
      expect_edges[14*k+:7]   = ref_upper[k][6:0];
      expect_edges[14*k+7+:7] = ref_lower[k][6:0];
    end
    windows_checked++;
    if (!win_done) fail("win_done missing");
    if (win_busy) fail("win_busy still set with win_done");
    if (edges !== expect_edges) fail($sformatf("edges %h, expected %h", edges, expect_edges));
    for (int k = 0; k < 3; k++)
      if (int'(heights[8*k+:8]) != expect_heights[k])
        fail($sformatf("eye %0d height %0d, expected %0d", k, heights[8*k+:8], expect_heights[k]));
    if (int'(min_height) != expect_min)
      fail($sformatf("minimum %0d, expected %0d", min_height, expect_min));
    if (int'(worst_eye) != expect_worst)
      fail($sformatf("worst eye %0d, expected %0d", worst_eye, expect_worst));
    if (longint'(closed_fig) != expect_closed)
      fail($sformatf("closed-eye figure %0d, expected %0d", closed_fig, expect_closed));
    $display(
        "window %0d: edges u/l %0d/%0d %0d/%0d %0d/%0d heights %0d %0d %0d min %0d worst %0d closed %0d",
        windows_checked, ref_upper[0], ref_lower[0], ref_upper[1], ref_lower[1], ref_upper[2],
        ref_lower[2], expect_heights[0], expect_heights[1], expect_heights[2], expect_min,
        expect_worst, expect_closed);
  endtask

  // An abort ends a window in flight, the publish cycle included. The monitor
  // is idle from the next cycle with its code and results unchanged.
  task automatic abort_reference(input bit in_flight);
    if (in_flight) begin
      aborts_in_flight++;
      if (|group_enable) aborts_counting++;
      if (dut.tree_enable) aborts_tree++;
      if (!ref_busy && done_due == cycle + 1) aborts_publish++;
      if (ref_bg) aborts_background++;
    end else if (win_start) begin
      aborts_with_start++;
    end
    ref_busy = 1'b0;
    if (done_due > cycle) done_due = -1;
    hold_valid = 1'b1;
    hold_code = dac_code;
    hold_results = {heights, min_height, worst_eye, closed_fig, edges};
  endtask

  task automatic check_hold();
    if (win_busy) fail("win_busy set after an abort");
    if (dac_code !== hold_code)
      fail($sformatf("dac_code %0d after an abort, held %0d", $signed(dac_code), $signed(hold_code)
           ));
    if ({heights, min_height, worst_eye, closed_fig, edges} !== hold_results)
      fail("results changed after an abort");
  endtask

  task automatic reference_cycle(input bit strobe);
    logic [13:0] expect_enable;
    bit tick;
    bit in_flight;
    in_flight = ref_busy || (done_due == cycle + 1);
    if (hold_valid && !ref_busy) check_hold();
    expect_enable = '0;
    tick = ref_bg ? strobe : 1'b1;
    if (ref_busy) begin
      window_cycles++;
      for (int g = 0; g < GROUPS; g++) group_active[g] += group_enable[g];
      tree_active += dut.tree_enable;
      if ($signed(dac_code) != ref_code)
        fail($sformatf("dac_code %0d, expected %0d", $signed(dac_code), ref_code));
      if (!win_busy) fail("win_busy low inside the window");
      if (tick) begin
        if (ref_tick >= ref_settle + 1 && ref_tick <= ref_settle + ref_length) begin
          expect_enable = ref_mask;
          count_word();
        end
        if (dut.tree_enable) tree_ticks++;
        if (ref_tick == ref_period - 1) begin
          end_dwell();
          ref_tick = 0;
        end else begin
          ref_tick++;
        end
      end else if (dut.tree_enable) begin
        fail("tree clock enabled off the strobe");
      end
    end else if (dut.tree_enable) begin
      fail("tree clock enabled outside a window");
    end
    if (group_enable !== expect_enable)
      fail($sformatf("group_enable %h, expected %h", group_enable, expect_enable));
    for (int g = 0; g < GROUPS; g++)
      if (group_enable[g] && !previous_enable[g] && !cfg_lane_mask[g] && !ref_mask[g])
        masked_rises++;
    previous_enable = group_enable;
    if (cycle == done_due) check_results();
    else if (win_done) fail("unexpected win_done");
    if (win_abort) abort_reference(in_flight);
    if (win_start && !win_abort && !ref_busy && cycle > done_due) start_reference();
  endtask

  // FRONT END
  // The word on the port in cycle c + 1 is the one sampled in cycle c,
  // sliced against the code on dac_code in cycle c.
  int source_kind;
  int noise_half;
  bit sparse_source;  // background: new words only for strobe cycles
  int directed_upper = -20;
  int directed_lower = 45;
  localparam int CENTRE[4] = '{-48, -16, 16, 48};
  int constant_code = 1000;
  int constant_levels = 2;
  int constant_sample[4] = '{60, -60, 0, 0};

  task automatic drive_word(input bit next_strobe);
    logic [223:0] decisions;
    logic [111:0] errors_bits;
    int code;
    code = int'($signed(dac_code));
    decisions = afe_dec;
    errors_bits = afe_err;
    case (source_kind)
      SRC_RANDOM: begin
        for (int i = 0; i < 7; i++) decisions[32*i+:32] = $urandom;
        for (int i = 0; i < 4; i++) errors_bits[32*i+:32] = $urandom;
      end
      SRC_LEVELS: begin
        if (!sparse_source || next_strobe) begin
          for (int l = 0; l < LANES; l++) begin
            int unsigned random;
            int level;
            int sample;
            random = $urandom;
            level  = random & 3;
            sample = CENTRE[level];
            for (int t = 0; t < 3; t++)
            sample += int'((random >> (2 + 8 * t)) & 255) % (2 * noise_half + 1) - noise_half;
            decisions[2*l+:2] = level[1:0];
            errors_bits[l] = sample > code;
          end
        end
      end
      SRC_CONSTANT: begin
        // lane l decides level l mod constant_levels
        if (code != constant_code) begin
          constant_code = code;
          for (int l = 0; l < LANES; l++) begin
            int level;
            level = l % constant_levels;
            decisions[2*l+:2] = level[1:0];
            errors_bits[l] = constant_sample[level] > code;
          end
        end
      end
      default: begin
        // lanes 0 to 7 only, all decided level 1
        longint offset;
        int phase;
        offset = cycle + 1 - ref_start_cycle;
        phase = (ref_busy && offset >= 0) ? int'(offset % ref_period) : -1;
        decisions = '0;
        errors_bits = '0;
        for (int l = 0; l < GROUP_LANES; l++) begin
          int sample;
          sample = 30;
          if (phase == ref_settle || phase == ref_settle + 1 || phase == ref_settle + ref_length + 1)
            sample = (l < 4) ? -64 : 100;
          if (phase == ref_settle + ref_length) begin
            if (l == 0) sample = directed_upper;
            if (l == 1) sample = directed_lower;
          end
          decisions[2*l+:2] = 2'd1;
          errors_bits[l] = sample > code;
        end
      end
    endcase
    afe_dec <= decisions;
    afe_err <= errors_bits;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_count = 0;
      drive_word(1'b0);
    end else begin
      reference_cycle(slot_count == 15);
      slot_count = (slot_count + 1) % 16;
      drive_word(slot_count == 15);
    end
    cycle++;
  end

  // TEST SEQUENCE
  task automatic run_window(input int kind, input int n, input int scale, input int settle,
                            input logic [13:0] mask, input bit background, input bit disturb);
    longint limit;
    source_kind   = kind;
    sparse_source = background;
    @(negedge clk);
    cfg_exp_n = 5'(n);
    cfg_dwell_scale = 2'(scale);
    cfg_settle = 8'(settle);
    cfg_lane_mask = mask;
    bg_mode = background;
    win_start = 1'b1;
    @(negedge clk);
    win_start = 1'b0;
    if (disturb) begin
      // the window keeps the configuration it started with
      cfg_lane_mask = ~mask;
      cfg_settle = 8'(settle + 3);
      cfg_exp_n = 5'd11;
    end
    limit = 64'd48 * (settle + GAP + (64'd1 << ((n < 10 ? 10 : n) - 1 + scale))) * (background ? 16 : 1) + 200;
    while (ref_busy && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (ref_busy) fail("window did not end");
    repeat (4) @(negedge clk);
  endtask

  // Abort point: 0 is the start cycle, a positive offset that many cycles
  // after it, and -1 the cycle before the done pulse.
  task automatic run_aborted_window(input int kind, input int n, input int scale, input int settle,
                                    input logic [13:0] mask, input bit background,
                                    input longint offset);
    longint start_cycle;
    longint limit;
    source_kind   = kind;
    sparse_source = background;
    @(negedge clk);
    cfg_exp_n = 5'(n);
    cfg_dwell_scale = 2'(scale);
    cfg_settle = 8'(settle);
    cfg_lane_mask = mask;
    bg_mode = background;
    win_start = 1'b1;
    win_abort = (offset == 0);
    start_cycle = cycle;
    @(negedge clk);
    win_start = 1'b0;
    win_abort = 1'b0;
    if (offset != 0) begin
      limit = 64'd48 * (settle + GAP + (64'd1 << (n - 1 + scale))) * (background ? 16 : 1) + 200;
      while (limit > 0 && (offset > 0 ? cycle < start_cycle + offset : done_due != cycle + 1)) begin
        @(negedge clk);
        limit--;
      end
      if (!ref_busy && done_due != cycle + 1) fail("abort point outside the window");
      win_abort = 1'b1;
      @(negedge clk);
      win_abort = 1'b0;
    end
    repeat (20) @(negedge clk);
    if (ref_busy) fail("window still running after an abort");
  endtask

  function automatic longint window_span(input int n, input int settle, input bit background);
    return 64'd42 * (settle + GAP + (64'd1 << (n - 1))) * (background && BG_MONITOR == 1 ? 16 : 1);
  endfunction

  task automatic check_duty();
    real limit;
    limit = 1.0 / 16 + 0.003;
    background_windows++;
    for (int g = 0; g < GROUPS; g++)
      if (real'(group_active[g]) / window_cycles > limit)
        fail($sformatf("group %0d enable duty %f", g, real'(group_active[g]) / window_cycles));
    if (real'(tree_active) / window_cycles > limit)
      fail($sformatf("tree enable duty %f", real'(tree_active) / window_cycles));
    $display("background window: %0d cycles, group 0 duty %f, tree duty %f", window_cycles,
             real'(group_active[0]) / window_cycles, real'(tree_active) / window_cycles);
  endtask

  initial begin
    int seed;
    bit short_run;
    short_run = $test$plusargs("quick");
    rst_n = 1'b0;
    test_en = 1'b0;
    win_start = 1'b0;
    win_abort = 1'b0;
    bg_mode = 1'b0;
    cfg_exp_n = 5'd10;
    cfg_dwell_scale = 2'd0;
    cfg_settle = 8'd16;
    cfg_lane_mask = 14'h3FFF;
    source_kind = SRC_RANDOM;
    noise_half = 5;
    sparse_source = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // random words: class and hit counts with several masks
    run_window(SRC_RANDOM, 10, 0, 16, 14'h3FFF, 1'b0, 1'b0);
    run_window(SRC_RANDOM, 10, 0, 3, 14'($urandom), 1'b0, 1'b1);
    run_window(SRC_RANDOM, 3, 0, 1, 14'h0000, 1'b0, 1'b0);

    // level distributions: open eyes, a settle of 0, then closed eyes
    noise_half = 5;
    run_window(SRC_LEVELS, 10, 0, 16, 14'h3FFF, 1'b0, 1'b0);
    run_window(SRC_LEVELS, 10, 1, 0, 14'($urandom) | 14'h0001, 1'b0, 1'b0);
    noise_half = 8;
    run_window(SRC_LEVELS, 10, 0, 5, 14'h3FFF, 1'b0, 1'b0);
    if (!short_run) begin
      noise_half = 4;
      run_window(SRC_LEVELS, 12, 0, 9, 14'($urandom) | 14'h0100, 1'b0, 1'b0);
    end

    // background mode
    if (BG_MONITOR == 1) begin
      noise_half = 5;
      run_window(SRC_LEVELS, 10, 0, 4, 14'h3FFF, 1'b1, 1'b0);
      check_duty();
    end else begin
      // the mode input is ignored without the background monitor
      run_window(SRC_LEVELS, 10, 0, 4, 14'h3FFF, 1'b1, 1'b0);
    end

    // aborts at random points, each followed by a full window
    noise_half = 5;
    run_aborted_window(SRC_LEVELS, 10, 0, 6, 14'h3FFF, 1'b0, 0);
    run_window(SRC_LEVELS, 10, 0, 6, 14'h3FFF, 1'b0, 1'b0);
    run_aborted_window(SRC_LEVELS, 10, 0, 6, 14'h3FFF, 1'b0, 1);
    run_window(SRC_RANDOM, 10, 0, 6, 14'($urandom), 1'b0, 1'b0);
    run_aborted_window(SRC_LEVELS, 10, 0, 6, 14'h3FFF, 1'b0, -1);
    run_window(SRC_LEVELS, 10, 0, 6, 14'h3FFF, 1'b0, 1'b0);
    for (int i = 0; i < (short_run ? 2 : 5); i++) begin
      run_aborted_window(SRC_LEVELS, 10, 0, 6, 14'($urandom) | 14'h0001, 1'b0, 1 + $urandom_range(
                         0, int'(window_span(10, 6, 1'b0))));
      run_window(SRC_LEVELS, 10, 0, 6, 14'h3FFF, 1'b0, 1'b0);
    end
    run_aborted_window(SRC_LEVELS, 10, 0, 4, 14'h3FFF, 1'b1, 1 + $urandom_range(
                       0, int'(window_span(10, 4, 1'b1))));
    run_window(SRC_LEVELS, 10, 0, 4, 14'h3FFF, 1'b0, 1'b0);
    run_aborted_window(SRC_LEVELS, 10, 0, 4, 14'h3FFF, 1'b1, 1 + $urandom_range(
                       0, int'(window_span(10, 4, 1'b1)) / 4));
    run_window(SRC_LEVELS, 10, 0, 4, 14'h3FFF, 1'b1, 1'b0);

    // eye 2 one code high only when the very last dwell moves its lower edge
    constant_code   = 1000;
    constant_levels = 4;
    constant_sample = '{-50, -20, 20, 22};
    run_window(SRC_CONSTANT, 10, 0, 7, 14'h3FFF, 1'b0, 1'b0);
    if (edges !== {7'd20, 7'd21, -7'sd20, 7'd19, -7'sd50, -7'sd21} || min_height != 8'd1 ||
        worst_eye != 2'd2 || closed_fig != 24'd0)
      fail($sformatf(
           "last-step window: edges %h, minimum %0d, worst %0d", edges, min_height, worst_eye));

    // closed eye 2 with u = 60, so the first closed-eye dwell is clamped at 63;
    // 28 lanes a level hit in each dwell of 512 cycles
    constant_code   = 1000;
    constant_levels = 4;
    constant_sample = '{-50, 0, 100, 61};
    run_window(SRC_CONSTANT, 10, 0, 6, 14'h3FFF, 1'b0, 1'b0);
    if (edges !== {7'd63, 7'd60, 7'd0, 7'd63, -7'sd50, -7'sd1} || min_height != 8'd0 ||
        worst_eye != 2'd2 || closed_fig != 24'd28672)
      fail($sformatf(
           "upper clamp window: edges %h, minimum %0d, worst %0d, closed %0d",
           edges,
           min_height,
           worst_eye,
           closed_fig
           ));

    // closed eye 1 with l = -61, so the second closed-eye dwell is clamped at -64
    constant_code   = 1000;
    constant_sample = '{-100, -61, -100, 0};
    run_window(SRC_CONSTANT, 10, 0, 6, 14'h3FFF, 1'b0, 1'b0);
    if (edges !== {-7'sd64, -7'sd1, -7'sd61, -7'sd64, -7'sd64, -7'sd62} || min_height != 8'd0 ||
        worst_eye != 2'd1 || closed_fig != 24'd28672)
      fail($sformatf(
           "lower clamp window: edges %h, minimum %0d, worst %0d, closed %0d",
           edges,
           min_height,
           worst_eye,
           closed_fig
           ));

    // saturated closed-eye figure: 112 hits a cycle over two dwells of 2^18 cycles
    if (!short_run) begin
      constant_code   = 1000;
      constant_levels = 2;
      constant_sample = '{60, -60, 0, 0};
      run_window(SRC_CONSTANT, 17, 2, 2, 14'h3FFF, 1'b0, 1'b0);
      if (closed_fig != 24'hFFFFFF || min_height != 8'd0 || $signed(
              edges[6:0]
          ) != -61 || $signed(
              edges[13:7]
          ) != 60)
        fail($sformatf(
             "saturating window: closed %0d, minimum %0d, eye 0 %0d/%0d",
             closed_fig,
             min_height,
             $signed(
                 edges[6:0]
             ),
             $signed(
                 edges[13:7]
             )
             ));
    end

    // n = 20 edge search on directed outliers
    if (!short_run) begin
      run_window(SRC_DIRECTED, 20, 0, 16, 14'h0001, 1'b0, 1'b0);
      if (ref_upper[0] != directed_upper - 1 || ref_lower[1] != directed_lower || $signed(
              edges[6:0]
          ) != directed_upper - 1 || $signed(
              edges[27:21]
          ) != directed_lower)
        fail($sformatf(
             "n = 20 edges %0d and %0d, expected %0d and %0d",
             $signed(
                 edges[6:0]
             ),
             $signed(
                 edges[27:21]
             ),
             directed_upper - 1,
             directed_lower
             ));
    end

    // every check must have run
    if (tree_checks < 3 * 1000) fail("adder tree checks did not run");
    if (windows_checked < 7) fail("windows were not checked");
    if (closed_windows < (short_run ? 3 : 4)) fail("closed-eye windows did not run");
    if (clamped_above < 1 || clamped_below < 1) fail("clamped closed-eye codes did not run");
    if (BG_MONITOR == 1 && background_windows < 1) fail("no background window ran");
    if (aborts_with_start < 1) fail("no abort met a start");
    if (aborts_publish < 1) fail("no abort in the publish cycle");
    if (aborts_in_flight < (short_run ? 5 : 8)) fail("aborts did not run");
    if (aborts_counting < 1 || aborts_tree < 1) fail("no abort during counting");
    if (BG_MONITOR == 1 && aborts_background < 2) fail("no background abort ran");
    if (masked_rises != 0) fail($sformatf("%0d masked group enables rose", masked_rises));
    $display("%0d windows, %0d dwells, %0d tree sums checked", windows_checked, dwells_checked,
             tree_checks);
    $display("%0d aborts in flight (%0d counting, %0d publish, %0d background), %0d with a start",
             aborts_in_flight, aborts_counting, aborts_publish, aborts_background,
             aborts_with_start);
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d errors", errors);
    $finish;
  end

endmodule
