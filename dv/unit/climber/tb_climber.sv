// Reference arithmetic is done in int against the narrower shared codes.
/* verilator lint_off WIDTH */
module tb_climber;

  parameter CM2_SEARCH = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // EVENT CODES
  localparam int EV_COMMAND = 1;
  localparam int EV_WINDOW = 2;

  localparam int WATCHDOG_CYCLES = 100000;

  // DESIGN PORTS
  logic        clk;
  logic        rst_n;
  logic        start;
  logic        abort;
  logic        clear;
  logic [ 7:0] cfg_win_budget;
  logic [ 9:0] cfg_hs_budget;
  logic        lock_loss;
  logic        cmd_valid;
  logic [ 1:0] cmd_type;
  logic [ 1:0] cmd_tap;
  logic [ 1:0] cmd_preset;
  logic        cmd_ready;
  logic        res_valid;
  logic [ 2:0] res_code;
  logic        win_start;
  logic        win_done;
  logic [ 7:0] min_height;
  logic [23:0] closed_fig;
  logic        done;
  logic        busy;
  logic [ 1:0] best_preset;
  logic [ 1:0] reason;
  logic [ 7:0] final_min;
  logic [ 3:0] lock_mask;
  logic [23:0] offsets;
  logic [ 7:0] windows;
  logic [15:0] handshakes;

  blt_hill_climber #(
      .CM2_SEARCH(CM2_SEARCH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .abort         (abort),
      .clear         (clear),
      .cfg_win_budget(cfg_win_budget),
      .cfg_hs_budget (cfg_hs_budget),
      .lock_loss     (lock_loss),
      .cmd_valid     (cmd_valid),
      .cmd_type      (cmd_type),
      .cmd_tap       (cmd_tap),
      .cmd_preset    (cmd_preset),
      .cmd_ready     (cmd_ready),
      .res_valid     (res_valid),
      .res_code      (res_code),
      .win_start     (win_start),
      .win_done      (win_done),
      .min_height    (min_height),
      .closed_fig    (closed_fig),
      .done          (done),
      .busy          (busy),
      .best_preset   (best_preset),
      .reason        (reason),
      .final_min     (final_min),
      .lock_mask     (lock_mask),
      .offsets       (offsets),
      .windows       (windows),
      .handshakes    (handshakes)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  bit verbose;
  int errors = 0;
  int checks = 0;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
    if (errors >= 20) begin
      $display("FAILED tb_climber: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  // PARTNER TRANSMITTER
  // Index 0 follows the design's commands, index 1 the reference run.
  int coef[2][4];
  int tap_min[4];
  int tap_max[4];
  int default_min[4];
  int default_max[4];
  int sum_max;
  int preset_coef[4][4];

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int partner_apply(input int who, input int kind, input int tap,
                                       input int preset);
    int sum;
    if (kind == CMD_PRESET) begin
      for (int t = 0; t < 4; t++) coef[who][t] = preset_coef[preset][t];
      return RES_UPDATED;
    end
    sum = 0;
    for (int t = 0; t < 4; t++) sum += magnitude(coef[who][t]);
    if (kind == CMD_INC) begin
      if ((coef[who][tap] >= tap_max[tap]) || ((coef[who][tap] >= 0) && (sum >= sum_max)))
        return RES_MAXIMUM;
      coef[who][tap]++;
      return RES_UPDATED;
    end
    if ((coef[who][tap] <= tap_min[tap]) || ((coef[who][tap] <= 0) && (sum >= sum_max)))
      return RES_MINIMUM;
    coef[who][tap]--;
    return RES_UPDATED;
  endfunction

  // METRIC SURFACE
  int target[4];
  int weight[4];
  int surface_height;
  int surface_shift;
  int fig_scale;

  task automatic surface_metric(input int who, output int height, output int figure);
    int distance;
    int raw;
    int level;
    distance = 0;
    for (int t = 0; t < 4; t++) distance += weight[t] * magnitude(coef[who][t] - target[t]);
    raw   = surface_height - distance;
    level = raw >>> surface_shift;
    if (level > 0) begin
      height = (level > 255) ? 255 : level;
      figure = 0;
    end else begin
      height = 0;
      figure = (1 - level) * fig_scale;
      if (figure > 24'hFFFFFF) figure = 24'hFFFFFF;
    end
  endtask

  function automatic bit better(input int height_a, input int fig_a, input int height_b,
                                input int fig_b);
    return (height_a > height_b) || ((height_a == 0) && (height_b == 0) && (fig_a < fig_b));
  endfunction

  function automatic int event_code(input int kind, input int command, input int tap,
                                    input int preset);
    return (kind << 12) | (command << 8) | (tap << 4) | preset;
  endfunction

  function automatic string event_text(input int code);
    int kind = code >> 12;
    int command = (code >> 8) & 15;
    if (kind == EV_WINDOW) return "window";
    if (command == CMD_PRESET) return $sformatf("preset %0d", code & 15);
    return $sformatf("%s tap %0d", (command == CMD_INC) ? "inc" : "dec", (code >> 4) & 15);
  endfunction

  // MARKED SETTINGS
  // A setting is the best preset with the c(+1), c(-1) and c(-2) offsets, 8 bits each.
  localparam int ROLE_PRESET = 0;
  localparam int ROLE_STEP = 1;
  localparam int ROLE_WINDOW = 2;
  localparam int ROLE_REVERT = 3;

  logic [25:0] expected_marks[$];  // oldest first

  function automatic logic [25:0] setting_key(input int preset, input int offset[4]);
    return {preset[1:0], offset[TAP_CP1][7:0], offset[TAP_CM1][7:0], offset[TAP_CM2][7:0]};
  endfunction

  function automatic bit is_marked(input logic [25:0] key);
    foreach (expected_marks[i]) if (expected_marks[i] == key) return 1;
    return 0;
  endfunction

  task automatic add_mark(input logic [25:0] key);
    expected_marks.push_back(key);
    if (expected_marks.size() > 4) void'(expected_marks.pop_front());
  endtask

  function automatic string setting_text(input logic [25:0] key);
    return $sformatf(
        "preset %0d c(-2) %0d c(-1) %0d c(+1) %0d",
        key[25:24],
        $signed(
            key[7:0]
        ),
        $signed(
            key[15:8]
        ),
        $signed(
            key[23:16]
        )
    );
  endfunction

  // REFERENCE RUN
  int expected_q[$];
  // Per expected event: its role, the farthest setting of the move in flight, the move's
  // step, the step number within the move and the pass of the descent.
  int event_role_q[$];
  logic [25:0] event_far_q[$];
  int event_step_q[$];
  int event_index_q[$];
  int event_pass_q[$];
  int expected_rejected;
  int expected_pass;
  int expected_final_rejected;
  int expected_best;
  int expected_reason;
  int expected_min;
  int expected_windows;
  int expected_handshakes;
  int expected_offset[4];
  logic [3:0] expected_mask;

  function automatic void push_event(input int code, input int role, input logic [25:0] far,
                                     input int step, input int index, input int pass);
    expected_q.push_back(code);
    event_role_q.push_back(role);
    event_far_q.push_back(far);
    event_step_q.push_back(step);
    event_index_q.push_back(index);
    event_pass_q.push_back(pass);
  endfunction

  task automatic reference_run(input logic [3:0] mask, input int window_budget,
                               input int handshake_budget);
    int used_windows;
    int used_handshakes;
    bit measured;
    int best;
    int last;
    int best_height;
    int best_fig;
    int height;
    int figure;
    int record_height;
    int record_fig;
    int last_increment[4];
    int step;
    bit accepted;
    bit finished;
    int taps[$];
    int taken;
    int code;
    bit increment;
    int pass;
    int pass_rejected;
    int direction;
    int reach[4];
    bit blocked;
    logic [25:0] far;

    expected_q.delete();
    event_role_q.delete();
    event_far_q.delete();
    event_step_q.delete();
    event_index_q.delete();
    event_pass_q.delete();
    expected_rejected = 0;
    expected_final_rejected = 0;
    pass = 0;
    used_windows = 0;
    used_handshakes = 0;
    measured = 0;
    best = 0;
    last = 0;
    best_height = 0;
    best_fig = 0;

    // presets
    for (int p = 0; p < 4; p++) begin
      if (mask[p]) continue;
      push_event(event_code(EV_COMMAND, CMD_PRESET, 0, p), ROLE_PRESET, 0, 0, 0, 0);
      void'(partner_apply(1, CMD_PRESET, 0, p));
      used_handshakes++;
      push_event(event_code(EV_WINDOW, 0, 0, 0), ROLE_PRESET, 0, 0, 0, 0);
      used_windows++;
      surface_metric(1, height, figure);
      if (!measured || better(height, figure, best_height, best_fig)) begin
        best_height = height;
        best_fig = figure;
        best = p;
      end
      last = p;
      measured = 1;
    end
    if (measured && (best != last)) begin
      push_event(event_code(EV_COMMAND, CMD_PRESET, 0, best), ROLE_PRESET, 0, 0, 0, 0);
      void'(partner_apply(1, CMD_PRESET, 0, best));
      used_handshakes++;
    end

    // coordinate descent
    record_height = best_height;
    record_fig = best_fig;
    for (int t = 0; t < 4; t++) expected_offset[t] = 0;
    last_increment[TAP_CM2] = 1;
    last_increment[TAP_CM1] = 0;
    last_increment[TAP_CP1] = 0;
    last_increment[TAP_C0] = 0;
    step = HCL_START_STEP;
    taps.push_back(TAP_CM1);
    taps.push_back(TAP_CP1);
    if (CM2_SEARCH == 1) taps.push_back(TAP_CM2);
    finished = 0;
    while (!finished) begin
      accepted = 0;
      pass++;
      pass_rejected = 0;
      foreach (taps[i]) begin
        if (finished) break;
        for (int attempt = 0; attempt < 2; attempt++) begin
          increment = (attempt == 0) ? last_increment[taps[i]][0] : !last_increment[taps[i]][0];
          if (used_windows >= window_budget) begin
            expected_reason = HCL_WIN_BUDGET;
            finished = 1;
            break;
          end
          if (used_handshakes >= handshake_budget) begin
            expected_reason = HCL_HS_BUDGET;
            finished = 1;
            break;
          end

          // a move that would request a marked setting is rejected
          direction = increment ? 1 : -1;
          blocked   = 0;
          for (int k = 1; k <= step; k++) begin
            reach = expected_offset;
            reach[taps[i]] += k * direction;
            if (is_marked(setting_key(best, reach))) blocked = 1;
          end
          if (blocked) begin
            expected_rejected++;
            pass_rejected++;
            continue;
          end

          taken = 0;
          for (int s = 0; s < step; s++) begin
            reach = expected_offset;
            reach[taps[i]] += (s + 1) * direction;
            push_event(event_code(EV_COMMAND, increment ? CMD_INC : CMD_DEC, taps[i], 0), ROLE_STEP,
                       setting_key(best, reach), step, s + 1, pass);
            code = partner_apply(1, increment ? CMD_INC : CMD_DEC, taps[i], 0);
            used_handshakes++;
            if (code != RES_UPDATED) break;
            taken++;
          end
          if (taken == 0) continue;

          // A step answered at a limit left the partner where it was, so the window and the
          // reverts carry the setting of the last updated step.
          reach = expected_offset;
          reach[taps[i]] += taken * direction;
          far = setting_key(best, reach);
          push_event(event_code(EV_WINDOW, 0, 0, 0), ROLE_WINDOW, far, step, 0, pass);
          used_windows++;
          surface_metric(1, height, figure);
          if (better(height, figure, record_height, record_fig)) begin
            record_height = height;
            record_fig = figure;
            expected_offset[taps[i]] += increment ? taken : -taken;
            last_increment[taps[i]] = increment;
            accepted = 1;
            break;
          end
          for (int s = 0; s < taken; s++) begin
            push_event(event_code(EV_COMMAND, increment ? CMD_DEC : CMD_INC, taps[i], 0),
                       ROLE_REVERT, far, step, s + 1, pass);
            void'(partner_apply(1, increment ? CMD_DEC : CMD_INC, taps[i], 0));
            used_handshakes++;
          end
        end
      end
      if (!finished && !accepted) begin
        if (step == 1) begin
          expected_reason = HCL_CONVERGED;
          expected_final_rejected = pass_rejected;
          finished = 1;
        end else begin
          step = step / 2;
        end
      end
    end

    expected_pass = pass;
    expected_best = best;
    expected_min = record_height;
    expected_windows = used_windows;
    expected_handshakes = used_handshakes;
  endtask

  // REPLAY OF A REFERENCE-MODEL TRAJECTORY
  // The results and window metrics are taken in order from the model's trajectory file, and
  // the design must issue the model's commands and windows.
  bit replaying;
  int replay_codes[$];
  int replay_heights[$];
  int replay_figs[$];

  function automatic int replay_result(input int index);
    if (index < replay_codes.size()) return replay_codes[index];
    return RES_FAILED;
  endfunction

  task automatic replay_metric(input int index, output int height, output int figure);
    height = 0;
    figure = 24'hFFFFFF;
    if (index < replay_heights.size()) begin
      height = replay_heights[index];
      figure = replay_figs[index];
    end
  endtask

  function automatic int status_code(input string status);
    if (status == "updated") return RES_UPDATED;
    if (status == "minimum") return RES_MINIMUM;
    if (status == "maximum") return RES_MAXIMUM;
    return RES_FAILED;
  endfunction

  function automatic int reason_code(input string text);
    if (text == "converged") return HCL_CONVERGED;
    if (text == "window_budget") return HCL_WIN_BUDGET;
    if (text == "handshake_budget") return HCL_HS_BUDGET;
    return -1;
  endfunction

  // Reads a trajectory into the expected events, results and metrics. Returns 0 when the
  // file is missing or has no result line.
  function automatic bit load_trajectory(input string path);
    int fd;
    string line;
    string word;
    string status;
    int values[11];
    bit complete;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    complete = 0;
    expected_q.delete();
    replay_codes.delete();
    replay_heights.delete();
    replay_figs.delete();
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if ((line.len() < 2) || (line.substr(0, 0) == "#")) continue;
      void'($sscanf(line, "%s", word));
      if (word == "preset") begin
        void'($sscanf(line, "%s %d", word, values[0]));
        expected_q.push_back(event_code(EV_COMMAND, CMD_PRESET, 0, values[0]));
        replay_codes.push_back(RES_UPDATED);
      end else if ((word == "step") || (word == "revert")) begin
        void'($sscanf(line, "%s %d %d %s", word, values[0], values[1], status));
        expected_q.push_back(event_code(
                             EV_COMMAND, (values[1] > 0) ? CMD_INC : CMD_DEC, values[0], 0));
        replay_codes.push_back(status_code(status));
      end else if (word == "window") begin
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %d",
            word,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7],
            values[8]
        ));
        expected_q.push_back(event_code(EV_WINDOW, 0, 0, 0));
        replay_heights.push_back(values[7]);
        replay_figs.push_back(values[8]);
      end else if (word == "result") begin
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %s",
            word,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7],
            status
        ));
        expected_best = values[0];
        expected_offset[TAP_CM2] = values[1];
        expected_offset[TAP_CM1] = values[2];
        expected_offset[TAP_CP1] = values[3];
        expected_offset[TAP_C0] = 0;
        expected_min = values[4];
        expected_windows = values[6];
        expected_handshakes = values[7];
        expected_reason = reason_code(status);
        complete = 1;
      end
    end
    $fclose(fd);
    return complete;
  endfunction

  // REQUEST ENGINE AND EYE MONITOR MODELS
  int observed_q[$];
  int run_commands;  // commands and windows of the present run
  int run_windows;
  int previous_q[$];  // events of the run that the last start or abort ended
  int command_count;
  int fail_at;  // command number answered failed, 0 for never
  bit stale_enable;  // a restarted engine reports its dropped command as failed
  bit engine_held;  // the engine stays in init and takes no command
  bit request_pending;
  bit request_is_preset;
  int request_preset;
  int request_delay;
  int request_code;
  int init_left;
  int stale_left;
  bit window_busy;
  bit window_current;  // the window in flight belongs to the present run
  bit window_dropped;  // its done is not delivered
  bit window_queued;
  bit window_queued_current;
  int window_left;
  bit late_values;
  int late_height;
  int late_fig;
  bit window_after_preset;
  int window_preset;
  int done_count;
  int busy_cycles;

  // lock loss injection
  bit lock_armed;
  int lock_skip;
  int lock_target;
  bit lock_fired;
  bit lock_now;  // one lock loss in the next cycle, whatever the phase

  wire preset_command_taken = cmd_valid && cmd_ready && (cmd_type == CMD_PRESET);
  wire preset_result_awaited = request_is_preset && (request_pending || res_valid);
  wire preset_window_open = window_after_preset &&
      (window_busy || window_queued || win_start || win_done);
  int phase_preset;
  always_comb begin
    phase_preset = -1;
    if (preset_command_taken) phase_preset = cmd_preset;
    else if (preset_result_awaited) phase_preset = request_preset;
    else if (preset_window_open) phase_preset = window_preset;
  end

  // A climb event is in progress from the take of its command until its result, or while
  // its window runs. A revert still waiting for the engine belongs to a move in flight.
  bit climb_armed;
  int climb_event;
  bit climb_revert;
  int climb_skip;
  bit climb_fired;
  wire climb_offered = cmd_valid && (cmd_ready || climb_revert) &&
      (observed_q.size() == climb_event);
  wire climb_started = observed_q.size() == (climb_event + 1);
  wire climb_running = request_pending || (window_busy && window_current) ||
      (window_queued && window_queued_current);
  wire climb_phase = climb_offered || (climb_started && climb_running);

  // Lock loss is decided at the falling edge from the phase of the present cycle, so the
  // design samples it in the same phase that the testbench judged.
  always @(negedge clk) begin
    lock_loss <= lock_now;
    lock_now = 0;
    if (lock_armed && (phase_preset == lock_target)) begin
      if (lock_skip == 0) begin
        lock_loss <= 1'b1;
        lock_armed = 0;
        lock_fired = 1;
      end else begin
        lock_skip--;
      end
    end
    if (climb_armed && climb_phase) begin
      if (climb_skip == 0) begin
        lock_loss <= 1'b1;
        climb_armed = 0;
        climb_fired = 1;
      end else begin
        climb_skip--;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    int height;
    int figure;
    if (!rst_n) begin
      cmd_ready  <= 1'b0;
      res_valid  <= 1'b0;
      res_code   <= RES_NONE;
      win_done   <= 1'b0;
      min_height <= 8'd0;
      closed_fig <= 24'd0;
      request_pending   = 0;
      request_is_preset = 0;
      init_left         = 0;
      stale_left        = 0;
      window_busy       = 0;
      window_dropped    = 0;
      window_queued     = 0;
      late_values       = 0;
    end else begin
      res_valid <= 1'b0;
      win_done  <= 1'b0;

      // request engine
      if (start || abort) begin
        previous_q = observed_q;
        observed_q.delete();
        run_commands = 0;
        run_windows  = 0;
        if (request_pending && stale_enable) stale_left = 1 + $urandom_range(2);
        request_pending = 0;
        request_is_preset = 0;
        window_after_preset = 0;
        window_current = 0;
        init_left = 2 + $urandom_range(8);
        cmd_ready <= 1'b0;
      end else if (cmd_valid && cmd_ready) begin
        command_count++;
        observed_q.push_back(event_code(
                             EV_COMMAND,
                             cmd_type,
                             (cmd_type == CMD_PRESET) ? 0 : cmd_tap,
                             (cmd_type == CMD_PRESET) ? cmd_preset : 0
                             ));
        if (window_busy && window_current) fail("command accepted during a window");
        if (command_count == fail_at) request_code = RES_FAILED;
        else if (replaying) request_code = replay_result(run_commands);
        else request_code = partner_apply(0, cmd_type, cmd_tap, cmd_preset);
        run_commands++;
        request_is_preset = (cmd_type == CMD_PRESET);
        request_preset = cmd_preset;
        window_after_preset = request_is_preset;
        window_preset = cmd_preset;
        request_pending = 1;
        request_delay = 1 + $urandom_range(11);
        cmd_ready <= 1'b0;
      end else if (request_pending) begin
        request_delay--;
        if (request_delay == 0) begin
          res_valid <= 1'b1;
          res_code  <= request_code[2:0];
          request_pending = 0;
          init_left = $urandom_range(3);
        end
      end else if (stale_left != 0) begin
        stale_left--;
        if (stale_left == 0) begin
          res_valid <= 1'b1;
          res_code  <= RES_FAILED;
        end
      end else if (init_left != 0) begin
        init_left--;
      end else begin
        cmd_ready <= !engine_held && ($urandom_range(3) != 0);
      end

      // eye monitor
      if (late_values) begin
        min_height <= late_height[7:0];
        closed_fig <= late_fig[23:0];
        late_values = 0;
      end
      // An abort drops the done of the window in flight, and a start that meets a busy
      // monitor waits for it, as the owner logic around the monitor does.
      if (abort) begin
        window_dropped = 1;
        window_queued  = 0;
      end
      if (window_busy) begin
        window_left--;
        if (window_left == 0) begin
          if (replaying) replay_metric(run_windows, height, figure);
          else surface_metric(0, height, figure);
          run_windows++;
          win_done <= !window_dropped;
          window_dropped = 0;
          window_busy = 0;
          if ($urandom_range(1) == 0) begin
            min_height <= height[7:0];
            closed_fig <= figure[23:0];
          end else begin
            late_values = 1;
            late_height = height;
            late_fig = figure;
          end
        end else begin
          min_height <= 8'($urandom);
          closed_fig <= 24'($urandom);
        end
      end else if (win_done) begin
        window_after_preset = 0;
      end
      // A window start that meets an abort is dropped with it.
      if (win_start && !abort) begin
        if (window_queued) fail("window started while one is queued");
        if (!start) observed_q.push_back(event_code(EV_WINDOW, 0, 0, 0));
        window_queued = 1;
        window_queued_current = !start;
      end
      if (window_queued && !window_busy && !win_done) begin
        window_queued = 0;
        window_busy = 1;
        window_dropped = 0;
        window_current = window_queued_current;
        window_left = 3 + $urandom_range(30);
      end

      if (done) done_count++;
      if (busy) busy_cycles++;
    end
  end

  // SEQUENCES
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_start();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Half the restarts come as an abort, with the start one or two cycles later.
  task automatic abort_then_start();
    if ($urandom_range(1) == 1) begin
      @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      if ($urandom_range(1) == 1) @(posedge clk);
    end
  endtask

  // A start clears a full mask, then the run is predicted and started.
  task automatic begin_run(input int window_budget, input int handshake_budget);
    cfg_win_budget = window_budget[7:0];
    cfg_hs_budget  = handshake_budget[9:0];
    if (expected_mask == 4'hF) begin
      expected_mask = 4'h0;
      expected_marks.delete();
    end
    reference_run(expected_mask, window_budget, handshake_budget);
    pulse_start();
  endtask

  // A STOP or the entry to failed: an abort with a clear, which empties the mask and the
  // marked settings.
  task automatic pulse_stop();
    @(posedge clk);
    abort <= 1'b1;
    clear <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    clear <= 1'b0;
    expected_mask = 4'h0;
    expected_marks.delete();
  endtask

  task automatic new_surface(input bit closed);
    weight[TAP_CM2] = 1 + $urandom_range(5);
    weight[TAP_CM1] = 1 + $urandom_range(5);
    weight[TAP_C0]  = $urandom_range(3);
    weight[TAP_CP1] = 1 + $urandom_range(5);
    target[TAP_CM2] = int'($urandom_range(20)) - 10;
    target[TAP_CM1] = int'($urandom_range(30)) - 22;
    target[TAP_C0]  = 28 + $urandom_range(14);
    target[TAP_CP1] = int'($urandom_range(30)) - 22;
    surface_shift   = $urandom_range(2);
    fig_scale       = 1 + $urandom_range(5000);
    surface_height  = closed ? int'($urandom_range(20)) - 10 : 20 + $urandom_range(120);

    // Odd limits let a move of two stop after one step.
    for (int t = 0; t < 4; t++) begin
      tap_min[t] = default_min[t];
      tap_max[t] = default_max[t];
    end
    sum_max = SUM_MAX_INIT;
    if ($urandom_range(1) == 1) begin
      for (int t = 0; t < 4; t++) begin
        tap_min[t] += $urandom_range(1);
        tap_max[t] -= $urandom_range(1);
      end
      sum_max -= $urandom_range(1);
    end
  endtask

  task automatic compare_queue(input int seen_q[$], input int want_q[$], input bit prefix_only,
                               input string label);
    int length;
    length = seen_q.size();
    checks++;
    if (!prefix_only && (length != want_q.size())) begin
      fail($sformatf("%s: %0d events seen, %0d expected", label, length, want_q.size()));
    end
    if (length > want_q.size()) begin
      fail($sformatf("%s: %0d events seen, at most %0d expected", label, length, want_q.size()));
      length = want_q.size();
    end
    for (int i = 0; i < length; i++) begin
      if (seen_q[i] != want_q[i]) begin
        fail($sformatf(
             "%s: event %0d is %s, expected %s",
             label,
             i,
             event_text(
                 seen_q[i]
             ),
             event_text(
                 want_q[i]
             )
             ));
        if (verbose) begin
          for (int j = 0; j < seen_q.size() || j < want_q.size(); j++)
          $display(
              "  %0d: %s | %s",
              j,
              (j < seen_q.size()) ? event_text(
                  seen_q[j]
              ) : "-",
              (j < want_q.size()) ? event_text(
                  want_q[j]
              ) : "-"
          );
        end
        break;
      end
    end
  endtask

  // The design's marks are compared as a set, because the entry that holds each one is
  // its own choice.
  task automatic compare_marks(input string label);
    logic [3:0] valid;
    logic [25:0] stored[4];
    int count;
    bit found;
    valid = {
      dut.g_mark[3].valid_q, dut.g_mark[2].valid_q, dut.g_mark[1].valid_q, dut.g_mark[0].valid_q
    };
    stored[0] = dut.g_mark[0].setting_q;
    stored[1] = dut.g_mark[1].setting_q;
    stored[2] = dut.g_mark[2].setting_q;
    stored[3] = dut.g_mark[3].setting_q;
    count = 0;
    for (int i = 0; i < 4; i++) if (valid[i]) count++;
    if (count != expected_marks.size())
      fail($sformatf("%s: %0d marked settings, expected %0d", label, count, expected_marks.size()));
    foreach (expected_marks[j]) begin
      found = 0;
      for (int i = 0; i < 4; i++) if (valid[i] && (stored[i] == expected_marks[j])) found = 1;
      if (!found) fail($sformatf("%s: %s not marked", label, setting_text(expected_marks[j])));
    end
  endtask

  task automatic compare_results(input string label);
    int offset_seen[4];
    checks++;
    offset_seen[TAP_CM2] = int'($signed(offsets[7:0]));
    offset_seen[TAP_CM1] = int'($signed(offsets[15:8]));
    offset_seen[TAP_CP1] = int'($signed(offsets[23:16]));
    if (reason != expected_reason[1:0])
      fail($sformatf("%s: reason %0d, expected %0d", label, reason, expected_reason));
    if (best_preset != expected_best[1:0])
      fail($sformatf("%s: best preset %0d, expected %0d", label, best_preset, expected_best));
    if (final_min != expected_min[7:0])
      fail($sformatf("%s: final minimum %0d, expected %0d", label, final_min, expected_min));
    if (windows != expected_windows[7:0])
      fail($sformatf("%s: windows %0d, expected %0d", label, windows, expected_windows));
    if (handshakes != expected_handshakes[15:0])
      fail($sformatf("%s: handshakes %0d, expected %0d", label, handshakes, expected_handshakes));
    if (lock_mask != expected_mask)
      fail($sformatf("%s: lock mask %b, expected %b", label, lock_mask, expected_mask));
    compare_marks(label);
    for (int t = 0; t < 4; t++) begin
      if ((t != TAP_C0) && (offset_seen[t] != expected_offset[t]))
        fail($sformatf(
             "%s: tap %0d offset %0d, expected %0d", label, t, offset_seen[t], expected_offset[t]));
    end
  endtask

  task automatic wait_done(input string label);
    int waited;
    waited = 0;
    while (!done && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    if (!done) fail($sformatf("%s: no done after %0d cycles", label, waited));
    @(posedge clk);
    if (busy) fail($sformatf("%s: busy after done", label));
  endtask

  // One run from start to done, checked against the reference run.
  task automatic full_run(input int window_budget, input int handshake_budget, input string label);
    begin_run(window_budget, handshake_budget);
    @(negedge clk);
    if (!busy) fail($sformatf("%s: not busy after start", label));
    wait_done(label);
    compare_queue(observed_q, expected_q, 0, label);
    compare_results(label);
  endtask

  // A run ended by a failed handshake: no done, nothing more issued.
  task automatic failed_run(input string label);
    int done_before;
    int length;
    int waited;
    if (expected_mask == 4'hF) begin
      expected_mask = 4'h0;
      expected_marks.delete();
    end
    reference_run(expected_mask, 80, 250);
    length = 0;
    foreach (expected_q[i]) if ((expected_q[i] >> 12) == EV_COMMAND) length++;
    command_count = 0;
    fail_at = 1 + $urandom_range(length - 1);
    done_before = done_count;
    begin_run(80, 250);
    @(negedge clk);
    waited = 0;
    while ((command_count < fail_at) && busy && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    if (command_count < fail_at) begin
      fail($sformatf("%s: run ended after %0d of %0d commands", label, command_count, fail_at));
    end
    waited = 0;
    while (!res_valid && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    cycles(3);
    if (busy) fail($sformatf("%s: busy after a failed result", label));
    length = observed_q.size();
    cycles(200);
    if (observed_q.size() != length) fail($sformatf("%s: activity after a failed result", label));
    if (done_count != done_before) fail($sformatf("%s: done after a failed result", label));
    compare_queue(observed_q, expected_q, 1, label);
    fail_at = 0;
  endtask

  // A run cut short by a start or a stop at a random point.
  task automatic cut_run(input bit use_abort, input string label);
    int cut_q[$];
    int done_before;
    done_before = done_count;
    begin_run(80, 250);
    cycles(5 + $urandom_range(3000));
    if (!busy) begin
      // finished done_before the cut
      compare_queue(observed_q, expected_q, 0, label);
      compare_results(label);
      return;
    end
    if (use_abort) begin
      pulse_stop();
      @(negedge clk);
      compare_queue(previous_q, expected_q, 1, label);
      if (busy) fail($sformatf("%s: busy after abort", label));
      cycles(300);
      if (observed_q.size() != 0) fail($sformatf("%s: activity after abort", label));
      if (done_count != done_before) fail($sformatf("%s: done after abort", label));
      if (lock_mask != 4'h0) fail($sformatf("%s: lock mask kept over a stop", label));
    end else begin
      cut_q = expected_q;
      full_run(80, 250, {label, " restart"});
      compare_queue(previous_q, cut_q, 1, {label, " cut"});
    end
  endtask

  // A start alone while the design's own window is in flight: the new run must wait for it.
  task automatic restart_in_window(input int window_count, input string label);
    int cut_q  [$];
    int waited;
    int seen;
    begin_run(80, 250);
    @(negedge clk);
    waited = 0;
    seen   = 0;
    while ((seen < window_count) && busy && (waited < WATCHDOG_CYCLES)) begin
      @(negedge clk);
      waited++;
      seen = 0;
      foreach (observed_q[i]) if ((observed_q[i] >> 12) == EV_WINDOW) seen++;
    end
    if (!window_busy) fail($sformatf("%s: no window in flight at the restart", label));
    cut_q = expected_q;
    full_run(80, 250, {label, " restart"});
    compare_queue(previous_q, cut_q, 1, {label, " cut"});
  endtask

  // A lock loss in a preset's handshake or window, followed by the restart.
  task automatic lock_run(input int target_preset, input int skip_range, input string label);
    int cut_q  [$];
    int waited;
    lock_target = target_preset;
    lock_skip   = $urandom_range(skip_range);
    lock_fired  = 0;
    begin_run(80, 250);
    lock_armed = 1;
    waited = 0;
    while (!lock_fired && !done && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    lock_armed = 0;
    if (!lock_fired) begin
      @(posedge clk);
      compare_queue(observed_q, expected_q, 0, label);
      compare_results(label);
      return;
    end
    expected_mask[target_preset] = 1'b1;
    cut_q = expected_q;
    cycles(1 + $urandom_range(4));
    abort_then_start();
    full_run(80, 250, {label, " restart"});
    compare_queue(previous_q, cut_q, 1, {label, " cut"});
  endtask

  // A lock loss in the handshake that returns the partner to the best preset.
  task automatic lock_return_run(input string label, output bit fired);
    int cut_q[$];
    int waited;
    int measured;
    int last;
    int seen;
    fired = 0;
    begin_run(80, 250);
    measured = 0;
    last = 0;
    for (int p = 0; p < 4; p++) begin
      if (!expected_mask[p]) begin
        measured++;
        last = p;
      end
    end
    if (expected_best == last) begin
      wait_done(label);
      compare_queue(observed_q, expected_q, 0, label);
      compare_results(label);
      return;
    end
    waited = 0;
    seen   = 0;
    while ((seen < measured) && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
      seen = 0;
      foreach (observed_q[i]) if ((observed_q[i] >> 12) == EV_WINDOW) seen++;
    end
    lock_target = expected_best;
    lock_skip = $urandom_range(2);  // the handshake is at least three cycles
    lock_fired = 0;
    lock_armed = 1;
    waited = 0;
    while (!lock_fired && !done && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    lock_armed = 0;
    if (!lock_fired) begin
      fail($sformatf("%s: the return handshake passed without the lock loss", label));
      return;
    end
    fired = 1;
    expected_mask[expected_best] = 1'b1;
    cut_q = expected_q;
    cycles(1 + $urandom_range(4));
    abort_then_start();
    full_run(80, 250, {label, " restart"});
    compare_queue(previous_q, cut_q, 1, {label, " cut"});
  endtask

  // A lock loss while the first preset command of a run waits for an engine in init. That
  // preset has had no handshake, so the mask keeps its bits and the restart measures it.
  task automatic lock_offered_run(input string label);
    int first;
    int waited;
    logic [3:0] mask_before;
    first = 0;
    while (expected_mask[first]) first++;
    mask_before  = expected_mask;
    engine_held  = 1;
    begin_run(80, 250);
    waited = 0;
    while (!cmd_valid && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    cycles($urandom_range(6));
    @(negedge clk);
    checks++;
    if (!cmd_valid || cmd_ready || (cmd_type != CMD_PRESET) || (cmd_preset != first[1:0])) begin
      fail($sformatf("%s: preset %0d not offered to a held engine", label, first));
    end
    lock_now = 1;
    cycles(3 + $urandom_range(4));
    @(negedge clk);
    if (lock_mask !== mask_before)
      fail($sformatf("%s: lock mask %b, expected %b", label, lock_mask, mask_before));
    if (observed_q.size() != 0) fail($sformatf("%s: command taken by a held engine", label));
    compare_marks(label);
    engine_held = 0;
    abort_then_start();
    full_run(80, 250, {label, " restart"});
    checks++;
    if (observed_q.size() == 0) fail($sformatf("%s restart: nothing requested", label));
    else if (observed_q[0] != event_code(EV_COMMAND, CMD_PRESET, 0, first))
      fail($sformatf("%s restart: %s requested first, expected preset %0d", label,
                     event_text(observed_q[0]), first));
  endtask

  // A stop with a start gap cycles later, or in the same cycle for 0, where the stop's abort
  // wins the run. The stop empties the mask and the marks, so the run measures every preset.
  task automatic stop_then_start(input int gap, input string label);
    cfg_win_budget = 8'd80;
    cfg_hs_budget  = 10'd250;
    expected_mask  = 4'h0;
    expected_marks.delete();
    reference_run(expected_mask, 80, 250);
    @(posedge clk);
    abort <= 1'b1;
    clear <= 1'b1;
    start <= (gap == 0);
    @(posedge clk);
    abort <= 1'b0;
    clear <= 1'b0;
    start <= 1'b0;
    if (gap > 0) begin
      cycles(gap - 1);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
    end
    @(negedge clk);
    checks++;
    if (lock_mask != 4'h0) fail($sformatf("%s: lock mask %b at the start", label, lock_mask));
    compare_marks({label, " at the start"});
    if (gap == 0) begin
      if (busy) fail($sformatf("%s: busy after a stop with a start", label));
      full_run(80, 250, {label, " after"});
      return;
    end
    if (!busy) fail($sformatf("%s: not busy after start", label));
    wait_done(label);
    compare_queue(observed_q, expected_q, 0, label);
    compare_results(label);
  endtask

  // Index of an event of the reference run by role and, where not 0, by the move's step,
  // the step number within the move and the pass. Returns -1 when there is none.
  function automatic int pick_event(input int role, input int step, input int index, input int pass,
                                    input bit first);
    int candidates[$];
    foreach (event_role_q[i]) begin
      if ((event_role_q[i] == role) && ((step == 0) || (event_step_q[i] == step)) &&
          ((index == 0) || (event_index_q[i] == index)) &&
          ((pass == 0) || (event_pass_q[i] == pass)))
        candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (first) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic bit step_requests(input logic [25:0] key);
    foreach (event_role_q[i])
    if ((event_role_q[i] == ROLE_STEP) && (event_far_q[i] == key)) return 1;
    return 0;
  endfunction

  // A lock loss in one climb event of the reference run marks the farthest setting of its
  // move. The restarted run must then reject every move that would request it.
  task automatic climb_lock_run(input int role, input int step, input int index,
                                input bit final_pass, input bit first, input string label,
                                output bit fired);
    int cut_q[$];
    int waited;
    int chosen;
    logic [25:0] mark;
    bit replaced;
    fired = 0;
    begin_run(80, 250);
    chosen = -1;
    if (!final_pass || (expected_reason == HCL_CONVERGED))
      chosen = pick_event(role, step, index, final_pass ? expected_pass : 0, first);
    if (chosen < 0) begin
      wait_done(label);
      compare_queue(observed_q, expected_q, 0, label);
      compare_results(label);
      return;
    end
    mark = event_far_q[chosen];
    climb_event = chosen;
    climb_revert = role == ROLE_REVERT;
    climb_skip = (role == ROLE_WINDOW) ? $urandom_range(2) : $urandom_range(1);
    climb_fired = 0;
    climb_armed = 1;
    waited = 0;
    while (!climb_fired && !done && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    climb_armed = 0;
    if (!climb_fired) begin
      fail($sformatf(
           "%s: event %0d (%s) passed without the lock loss",
           label,
           chosen,
           event_text(
               expected_q[chosen]
           )
           ));
      return;
    end
    fired = 1;
    replaced = expected_marks.size() == 4;
    add_mark(mark);
    if (verbose) $display("%s: event %0d marks %s", label, chosen, setting_text(mark));
    cut_q = expected_q;
    cycles(1 + $urandom_range(4));
    abort_then_start();
    full_run(80, 250, {label, " restart"});
    compare_queue(previous_q, cut_q, 1, {label, " cut"});
    // With the oldest mark gone the restart can take another path.
    checks++;
    if (!replaced && (expected_rejected == 0))
      fail($sformatf("%s: the restart rejected no move", label));
  endtask

  int seed;
  int runs;
  string trajectory_dir;
  string trajectory_path;
  int return_locks;
  logic [3:0] expected_kept;
  bit fired;
  int placed;
  int marks_made;
  logic [25:0] oldest;
  logic [25:0] cleared;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", runs)) runs = 20;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    for (int t = 0; t < 4; t++) begin
      preset_coef[0][t] = int'($signed(PRESET0_INIT[t*COEF_W+:COEF_W]));
      preset_coef[1][t] = int'($signed(PRESET1_INIT[t*COEF_W+:COEF_W]));
      preset_coef[2][t] = int'($signed(PRESET2_INIT[t*COEF_W+:COEF_W]));
      preset_coef[3][t] = int'($signed(PRESET3_INIT[t*COEF_W+:COEF_W]));
    end
    tap_min[TAP_CM2] = int'($signed(CM2_MIN_INIT));
    tap_max[TAP_CM2] = int'($signed(CM2_MAX_INIT));
    tap_min[TAP_CM1] = int'($signed(CM1_MIN_INIT));
    tap_max[TAP_CM1] = int'($signed(CM1_MAX_INIT));
    tap_min[TAP_C0] = int'($signed(C0_MIN_INIT));
    tap_max[TAP_C0] = int'($signed(C0_MAX_INIT));
    tap_min[TAP_CP1] = int'($signed(CP1_MIN_INIT));
    tap_max[TAP_CP1] = int'($signed(CP1_MAX_INIT));
    sum_max = SUM_MAX_INIT;
    for (int t = 0; t < 4; t++) begin
      default_min[t] = tap_min[t];
      default_max[t] = tap_max[t];
    end

    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    clear = 1'b0;
    cfg_win_budget = 8'd80;
    cfg_hs_budget = 10'd250;
    lock_armed = 0;
    lock_now = 0;
    engine_held = 0;
    climb_revert = 0;
    replaying = 0;
    fail_at = 0;
    stale_enable = 0;
    command_count = 0;
    done_count = 0;
    busy_cycles = 0;
    expected_mask = 4'h0;
    lock_loss = 1'b0;
    cycles(4);
    rst_n <= 1'b1;
    cycles(2);
    if (busy || cmd_valid || win_start || (lock_mask != 0)) fail("outputs active after reset");

    // reference-model trajectories, when given
    if ($value$plusargs("trajectories=%s", trajectory_dir)) begin
      if (CM2_SEARCH != 1) fail("trajectories need the c(-2) search");
      for (int c = 1; c <= 12; c++) begin
        trajectory_path = $sformatf("%s/ch%02d_trajectory.txt", trajectory_dir, c);
        if (!load_trajectory(trajectory_path)) begin
          fail($sformatf("cannot read %s", trajectory_path));
          continue;
        end
        if (expected_reason < 0) fail($sformatf("%s: unknown reason", trajectory_path));
        expected_mask = 4'h0;
        cfg_win_budget = 8'd80;
        cfg_hs_budget = 10'd250;
        replaying = 1;
        pulse_start();
        wait_done(trajectory_path);
        replaying = 0;
        compare_queue(observed_q, expected_q, 0, trajectory_path);
        compare_results(trajectory_path);
      end
    end

    // open eyes, default budgets
    for (int r = 0; r < runs; r++) begin
      new_surface(0);
      full_run(80, 250, $sformatf("open %0d", r));
    end

    // closed eyes ranked by the closed-eye figure
    for (int r = 0; r < runs / 2; r++) begin
      new_surface(1);
      full_run(80, 250, $sformatf("closed %0d", r));
    end

    // budgets large and small
    for (int r = 0; r < runs / 2; r++) begin
      new_surface(0);
      full_run(255, 1023, $sformatf("long %0d", r));
      full_run(4 + $urandom_range(16), 5 + $urandom_range(40), $sformatf("short %0d", r));
      full_run(0, 0, $sformatf("none %0d", r));
    end

    // failed handshakes, with and without a stale result after the restart
    for (int r = 0; r < runs / 2; r++) begin
      new_surface(0);
      stale_enable = r[0];
      failed_run($sformatf("failed %0d", r));
      full_run(80, 250, $sformatf("after failed %0d", r));
    end

    // restarts while a window is in flight
    for (int r = 0; r < runs / 2; r++) begin
      new_surface(r[0]);
      restart_in_window(1 + $urandom_range(6), $sformatf("window restart %0d", r));
    end

    // restarts and aborts at random points
    for (int r = 0; r < runs; r++) begin
      new_surface(r[1]);
      stale_enable = r[0];
      cut_run(r[2], $sformatf("cut %0d", r));
    end
    stale_enable = 0;

    // lock losses fill the mask one preset at a time, then a start clears it
    new_surface(0);
    expected_mask = 4'h0;
    for (int p = 0; p < 4; p++) begin
      lock_run(p, 3, $sformatf("lock %0d", p));
      if ((p < 3) && (lock_mask[p] !== 1'b1)) fail($sformatf("lock %0d: preset not marked", p));
      if ((p == 3) && (lock_mask !== 4'h0)) fail("lock 3: full mask not cleared by the restart");
    end
    full_run(80, 250, "lock full");
    if (lock_mask != 4'h0) fail("full lock mask not cleared by start");

    // the mask holds over starts and over an abort without a clear, and a stop clears it
    for (int r = 0; r < runs / 2; r++) begin
      new_surface(0);
      lock_run($urandom_range(3), 40, $sformatf("lock random %0d", r));
      full_run(80, 250, $sformatf("lock kept %0d", r));
      expected_kept = expected_mask;
      if (r[0]) begin
        @(posedge clk);
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        cycles(4);
        @(negedge clk);
        if (lock_mask != expected_kept) fail("lock mask changed by an abort without a clear");
        pulse_stop();
        @(negedge clk);
        if (lock_mask != 4'h0) fail("lock mask kept over a stop");
        full_run(80, 250, $sformatf("lock cleared %0d", r));
      end
    end

    // abort and start in one cycle: the abort wins the run, the start keeps the mask
    new_surface(0);
    begin_run(80, 250);
    cycles(20 + $urandom_range(200));
    @(posedge clk);
    start <= 1'b1;
    abort <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    abort <= 1'b0;
    @(negedge clk);
    if (busy) fail("abort with start: busy");
    cycles(300);
    if (observed_q.size() != 0) fail("abort with start: activity after the abort");
    if (lock_mask != expected_mask) fail("abort with start: lock mask changed");
    checks++;

    // lock loss while returning to the best preset
    return_locks = 0;
    for (int r = 0; (r < 4 * runs) && (return_locks < 4); r++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      lock_return_run($sformatf("lock return %0d", r), fired);
      return_locks += fired;
    end
    if (return_locks == 0) fail("no lock loss was placed in a return handshake");

    // lock loss while the first preset waits for the engine, with 0 to 3 presets marked
    for (int r = 0; r < 4; r++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      for (int p = 0; p < r; p++) begin
        lock_run(p, 3, $sformatf("lock offered %0d mark %0d", r, p));
        if (!expected_mask[p]) fail($sformatf("lock offered %0d: preset %0d not marked", r, p));
      end
      lock_offered_run($sformatf("lock offered %0d", r));
    end

    // CLIMB MARKS
    // lock loss in the first or second step of a step-2 move
    placed = 0;
    for (int r = 0; r < runs; r++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      climb_lock_run(ROLE_STEP, 2, 1 + (r % 2), 0, 0, $sformatf("climb step %0d", r), fired);
      placed += fired;
    end
    if (placed == 0) fail("no lock loss was placed in a step of a step-2 move");

    // lock loss in the window of a move
    placed = 0;
    for (int r = 0; r < runs; r++) begin
      new_surface(r[0]);
      pulse_stop();
      cycles(5);
      climb_lock_run(ROLE_WINDOW, 0, 0, 0, 0, $sformatf("climb window %0d", r), fired);
      placed += fired;
    end
    if (placed == 0) fail("no lock loss was placed in the window of a move");

    // lock loss in a revert
    placed = 0;
    for (int r = 0; r < runs; r++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      climb_lock_run(ROLE_REVERT, 0, 0, 0, 0, $sformatf("climb revert %0d", r), fired);
      placed += fired;
    end
    if (placed == 0) fail("no lock loss was placed in a revert");

    // Five lock losses, each in the first step of the descent. The fifth mark replaces the
    // oldest, which with c(-2) built is the first step of the unmarked run, so the next run
    // requests it again.
    new_surface(0);
    pulse_stop();
    cycles(5);
    marks_made = 0;
    oldest = '0;
    for (int r = 0; (r < 8) && (marks_made < 5); r++) begin
      climb_lock_run(ROLE_STEP, 0, 0, 0, 1, $sformatf("climb fifth %0d", r), fired);
      if (fired && (marks_made == 0)) oldest = expected_marks[0];
      marks_made += fired;
    end
    if (marks_made == 5) begin
      checks++;
      if (is_marked(oldest)) fail("climb fifth: the oldest mark was kept");
      full_run(80, 250, "climb fifth after");
      if ((CM2_SEARCH == 1) && !step_requests(oldest))
        fail("climb fifth: the replaced setting is not requested again");
    end else if (CM2_SEARCH == 1) begin
      fail($sformatf("climb fifth: %0d marks made, 5 expected", marks_made));
    end

    // marks cleared by a stop or the entry to failed
    placed = 0;
    for (int r = 0; r < runs / 2; r++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      climb_lock_run(r[0] ? ROLE_WINDOW : ROLE_STEP, 0, 0, 0, 0, $sformatf("climb stop %0d", r),
                     fired);
      if (!fired) continue;
      placed++;
      cleared = expected_marks[0];
      pulse_stop();
      @(negedge clk);
      compare_marks($sformatf("climb stop %0d cleared", r));
      full_run(80, 250, $sformatf("climb stop %0d after", r));
      if (!step_requests(cleared))
        fail($sformatf("climb stop %0d: the cleared setting is not requested again", r));
    end
    if (placed == 0) fail("no mark was cleared by a stop");

    // A stop with a start 0 to 3 cycles later, after a preset and a setting were marked. The
    // start must find the mask and the marks empty.
    for (int gap = 0; gap <= 3; gap++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      lock_run(1, 3, $sformatf("stop start %0d lock", gap));
      fired = 0;
      for (int r = 0; (r < 8) && !fired; r++) begin
        climb_lock_run(ROLE_STEP, 0, 0, 0, 0, $sformatf("stop start %0d climb %0d", gap, r),
                       fired);
      end
      checks++;
      if (!expected_mask[1] || (lock_mask != expected_mask) || (expected_marks.size() == 0))
        fail($sformatf("stop start %0d: mask %b and %0d marks before the stop", gap, lock_mask,
                       expected_marks.size()));
      stop_then_start(gap, $sformatf("stop start %0d", gap));
    end

    // marks cleared by a start that finds all four presets marked
    new_surface(0);
    pulse_stop();
    cycles(5);
    climb_lock_run(ROLE_WINDOW, 0, 0, 0, 0, "climb full mask", fired);
    if (!fired) fail("climb full mask: no mark placed");
    for (int p = 0; p < 4; p++) lock_run(p, 3, $sformatf("climb full mask lock %0d", p));
    checks++;
    if (expected_marks.size() != 0) fail("climb full mask: marks expected after the full mask");

    // marks cleared by a receive reset
    new_surface(0);
    pulse_stop();
    cycles(5);
    climb_lock_run(ROLE_STEP, 0, 0, 0, 0, "climb reset", fired);
    if (!fired) fail("climb reset: no mark placed");
    @(posedge clk);
    rst_n <= 1'b0;
    cycles(3);
    rst_n <= 1'b1;
    cycles(2);
    expected_mask = 4'h0;
    expected_marks.delete();
    compare_marks("climb reset cleared");
    full_run(80, 250, "climb reset after");

    // A lock loss in a window of the last pass. The restarted run rejects that move, and
    // unless the mark also blocks an earlier move its last pass has a rejected move and
    // still ends in convergence. The runs are counted where the reference run says so.
    placed = 0;
    for (int r = 0; (r < 4 * runs) && (placed < 3); r++) begin
      new_surface(0);
      pulse_stop();
      cycles(5);
      climb_lock_run(ROLE_WINDOW, 1, 0, 1, 0, $sformatf("climb converge %0d", r), fired);
      if (fired && (expected_reason == HCL_CONVERGED) && (expected_final_rejected > 0)) placed++;
    end
    if (placed == 0) fail("no converged run with a rejected move in its last pass");

    cycles(10);
    if (checks == 0) fail("nothing was checked");
    if (errors == 0) $display("PASSED tb_climber: %0d checks, seed %0d", checks, seed);
    else $display("FAILED tb_climber: %0d errors", errors);
    $finish;
  end

endmodule
