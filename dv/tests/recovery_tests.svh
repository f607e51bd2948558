// CYCLE LIMITS

function automatic longint recovery_cycles(string name);
  case (name)
    "lock_recovery":            return 8000000;
    "engine_fail_no_lock":      return 100000;
    "engine_fail_in_training":  return 100000;
    "engine_answer_at_expiry":  return 200000;
    "handshake_count":          return 3000000;
    "bg_abort":                 return 600000;
    "slow_partner_done":        return 100000;
    "climb_block":              return 8000000;
    "partner_fallback":         return 300000;
    "fallback_held_request":    return 200000;
    "fallback_in_hold":         return 200000;
    "fallback_next_command":    return 100000;
    "fallback_step_refused":    return 100000;
    "stop_at_failed_entry":     return 200000;
    "lock_loss_offered_preset": return 200000;
    "mask_clear_at_stop":       return 1500000;
    default:                    return 0;
  endcase
endfunction

// STATUS POLLING

// A background poll of STATUS records every restart with its cause and
// whether our deframer has been seen locked since the last restart.
bit          poll_enable = 0;
bit          our_lock = 0;
bit          lock_since_restart = 0;
int          polled_count = 0;
longint      restart_at [$];
int          restart_cause [$];

initial forever begin
  logic [31:0] status;
  rx_cycles(16);
  if (poll_enable) begin
    read_reg(REG_STATUS, status);
    if (int'(status[23:16]) > polled_count) begin
      for (int r = polled_count; r < int'(status[23:16]); r++) begin
        restart_at.push_back(cycle);
        restart_cause.push_back(int'(status[6:4]));
      end
      lock_since_restart = 0;
      $display("cycle %0d: restart count %0d, cause %0d, state %0d, lock %0d", cycle, status[23:16],
               status[6:4], status[2:0], status[8]);
    end
    polled_count = int'(status[23:16]);
    if (status[8] && !our_lock) $display("cycle %0d: lock", cycle);
    if (!status[8] && our_lock) $display("cycle %0d: lock gone", cycle);
    our_lock = status[8];
    if (our_lock) lock_since_restart = 1;
  end
end

task automatic wait_restarts(input int count, input longint timeout_cycles, output bit reached);
  longint start;
  start = cycle;
  reached = 0;
  while (cycle - start < timeout_cycles) begin
    if (restart_at.size() >= count) begin
      reached = 1;
      return;
    end
    rx_cycles(4);
  end
endtask

// PARTNER-SIDE REQUEST LOG

// Every hold-to-request edge that the partner received from us, rebuilt
// from the request fields of its good frames. Each edge is also checked to
// have been applied by the partner: a preset loaded, a step of one code, or
// a refusal at the limit.
typedef struct {
  longint     at;
  bit         preset;
  int         index;       // preset index, or tap for a step
  logic [1:0] code;
  bit         blind;       // sent while we had not locked since the last restart
  int         restarts;
} request_edge_t;

request_edge_t     edges [$];
bit                log_known = 0;
logic [15:0]       log_last = 16'h0000;
logic signed [6:0] log_coef [4];
int                unapplied = 0;
longint            preset_release_at = -1;      // last good frame dropping the preset bit
bit                frame_log_enable = 0;
longint            frame_log_at [$];
logic [15:0]       frame_log_req [$];

function automatic logic [1:0] request_code(logic [15:0] req, int t);
  logic [1:0] code;
  code = req[2*t +: 2];
  return (code == REQ_RSVD) ? REQ_HOLD : code;
endfunction

function automatic void add_edge(bit preset, int index, logic [1:0] code);
  request_edge_t entry;
  entry.at = cycle;
  entry.preset = preset;
  entry.index = index;
  entry.code = code;
  entry.blind = !lock_since_restart;
  entry.restarts = restart_at.size();
  edges.push_back(entry);
  if (preset) $display("cycle %0d: partner got preset %0d request%s", cycle, index, entry.blind ? " (no lock since restart)" : "");
endfunction

function automatic void unapplied_edge(string what);
  unapplied++;
  errors++;
  $error("partner did not apply %s", what);
endfunction

// The log and its check run in the recovery tests only.
initial forever begin
  logic [15:0] req;
  @(u_partner.rx_good_ev);
  if (test_group != GROUP_RECOVERY) continue;
  req = u_partner.rx_req;
  if (frame_log_enable) begin
    frame_log_at.push_back(cycle);
    frame_log_req.push_back(req);
  end
  if (log_known) begin
    if (req[REQ_PRESET_BIT] && !log_last[REQ_PRESET_BIT]) begin
      int index;
      bit loaded;
      index = int'(req[REQ_PIDX_LSB +: 2]);
      add_edge(1, index, 2'b00);
      loaded = 1;
      for (int t = 0; t < 4; t++)
        if (u_partner.pc[t] != u_partner.preset_tab[index][t] || u_partner.p_sts[t] != STS_UPDATED) loaded = 0;
      if (!u_partner.resp_frozen && !loaded) unapplied_edge($sformatf("preset %0d", index));
    end else if (!req[REQ_PRESET_BIT]) begin
      if (log_last[REQ_PRESET_BIT]) preset_release_at = cycle;
      for (int t = 0; t < 4; t++) begin
        logic [1:0] code;
        code = request_code(req, t);
        if (code != REQ_HOLD && request_code(log_last, t) == REQ_HOLD) begin
          bit done;
          add_edge(0, t, code);
          if (code == REQ_INC)
            done = u_partner.pc[t] == log_coef[t] + 7'sd1 || u_partner.p_sts[t] == STS_MAXIMUM;
          else
            done = u_partner.pc[t] == log_coef[t] - 7'sd1 || u_partner.p_sts[t] == STS_MINIMUM;
          if (!u_partner.resp_frozen && !done)
            unapplied_edge($sformatf("tap %0d request %0d (coefficient %0d, status %0d)", t, code,
                                     u_partner.pc[t], u_partner.p_sts[t]));
        end
      end
    end
  end
  log_known = 1;
  log_last = req;
  for (int t = 0; t < 4; t++) log_coef[t] = u_partner.pc[t];
end

function automatic int edges_after(longint since);
  int count;
  count = 0;
  foreach (edges[i]) if (edges[i].at >= since) count++;
  return count;
endfunction

// Last frame the partner sent, in receive cycles.
longint partner_frame_end_at = 0;

initial forever begin
  @(u_partner.tx_frame_done_ev);
  partner_frame_end_at = cycle;
end

// COMMON STEPS

function automatic string int_list(int values [$]);
  string text;
  text = "";
  foreach (values[i]) text = {text, (i > 0) ? "," : "", $sformatf("%0d", values[i])};
  return text;
endfunction

// Comma-separated integers from a plusarg, empty when absent.
function automatic void plusarg_list(input string name, output int values [$]);
  string text;
  int    position;
  values = {};
  if (!$value$plusargs({name, "=%s"}, text)) return;
  position = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text.getc(i) == ",") begin
      values.push_back(text.substr(position, i - 1).atoi());
      position = i + 1;
    end
  end
endfunction

// LOCK RECOVERY

// The front end garbles every decision while the partner runs one preset
// (+BLOCK_COEF, +BLOCKED=p). Training must lose lock or never gain it,
// recover through blind passes that step the recovery index over the
// presets outside the lock-breaking mask, and still reach mission.
task automatic test_lock_recovery();
  int          blocked;
  int          force_loss;
  int          cm1_max;
  int          causes [$];
  int          blind_seq [$];
  int          seen_causes [$];
  int          seen_blind [$];
  int          climber_presets [$];
  longint      masked_from;
  logic [31:0] data;
  logic [31:0] result;
  bit          reached;

  blocked = 1;
  force_loss = 0;
  void'($value$plusargs("BLOCKED=%d", blocked));
  void'($value$plusargs("FORCE_LOSS=%d", force_loss));
  plusarg_list("CAUSES", causes);
  plusarg_list("BLIND_SEQ", blind_seq);
  #1;
  check(u_afe.block_on, "no +BLOCK_COEF given to the front end");
  partner_defaults();

  // A partner c(-1) ceiling keeps the climb's steps off a blocked preset,
  // so only preset handshakes can break the lock.
  if ($value$plusargs("PARTNER_CM1_MAX=%d", cm1_max)) u_partner.lim_max[1] = 7'(cm1_max);
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  if (blocked != 0) wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_LOSS, 0);
  frame_log_enable = 1;
  write_reg(REG_CTRL, 32'h11);                 // START, CLIMB_EN
  fork partner_finish(); join_none

  // With FORCE_LOSS the partner falls silent during the first coordinate
  // descent after recovery, so a second blind pass shows the index skipping
  // the marked preset.
  if (force_loss) begin
    fork
      begin
        wait (restart_at.size() >= 1);
        wait (edges.size() > 0 && !edges[$].preset && edges[$].restarts >= 1 && !edges[$].blind);
        $display("cycle %0d: partner silent", cycle);
        u_partner.go_silent();
        rx_cycles(12 * 10);
        u_partner.resume();
      end
    join_none
  end

  wait_dut_state(SUP_MISSION, 7000000);
  read_reg(REG_STATUS, data);
  read_reg(REG_HCL_RESULT, result);
  $display("final status %08h, HCL_RESULT %08h, partner %0d %0d %0d %0d", data, result, u_partner.pc[0],
           u_partner.pc[1], u_partner.pc[2], u_partner.pc[3]);

  // restarts and their causes
  seen_causes = restart_cause;
  check(restart_at.size() == int'(data[23:16]), $sformatf("%0d restarts polled, STATUS counts %0d",
                                                         restart_at.size(), data[23:16]));
  check(int'(data[23:16]) < 8, $sformatf("restart count %0d reached MAX_RESTARTS", data[23:16]));
  check(int_list(seen_causes) == int_list(causes), $sformatf("restart causes %s, expected %s",
                                                             int_list(seen_causes), int_list(causes)));
  expect_reg(REG_CNT_RESTART, 32'(restart_at.size()), 32'hFFFF, "CNT_RESTART");
  read_reg(REG_CNT_LOSS, data);
  check(data >= 1, "CNT_LOSS did not count the lost lock");
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_RESTART] && data[IRQ_MISSION], $sformatf("IRQ_STATUS %02h lacks restart or mission", data));
  check(data[IRQ_LOCK_LOSS], $sformatf("IRQ_STATUS %02h lacks lock lost", data));

  // blind passes and the climber's presets
  masked_from = -1;
  foreach (restart_cause[r])
    if (masked_from < 0 && restart_cause[r] == CAUSE_LOCK_LOSS) masked_from = restart_at[r];
  check(masked_from >= 0, "no restart for lost lock");
  foreach (edges[i]) begin
    if (!edges[i].preset) continue;
    if (edges[i].blind) begin
      seen_blind.push_back(edges[i].index);
      check(edges[i].restarts > 0, $sformatf("preset %0d sent without lock before any restart", edges[i].index));
    end else if (masked_from >= 0 && edges[i].at > masked_from) begin
      climber_presets.push_back(edges[i].index);
      check(edges[i].index != blocked, $sformatf("climber requested the lock-breaking preset %0d at cycle %0d",
                                                 blocked, edges[i].at));
    end
  end
  foreach (restart_cause[r])
    if (r < blind_seq.size() && (restart_cause[r] == CAUSE_NO_LOCK || restart_cause[r] == CAUSE_LOCK_LOSS))
      blind_pass_check(r, blind_seq[r]);
  check(int_list(seen_blind) == int_list(blind_seq), $sformatf("blind preset requests %s, expected %s",
                                                               int_list(seen_blind), int_list(blind_seq)));
  $display("climber presets after the mask was set: %s", int_list(climber_presets));
  check(result[19:16] == 4'(1 << blocked), $sformatf("lock-breaking mask %h, expected %h", result[19:16],
                                                     4'(1 << blocked)));
  check(result[3:2] != HCL_RUNNING, "climber result still running in mission");
  check(rx_mission, "rx_mission low in mission");
endtask

// ENGINE FAILURE WITHOUT LOCK

// The partner is silent, so the engine's init times out (4 expiries of
// REQ_TIMEOUT) long before LOCK_TIMEOUT. The failure counts as lock not
// acquired and the next attempt starts with a blind pass.
task automatic blind_pass_check(input int pass, input int index);
  int     first;
  int     frames;
  longint restart_cycle;
  restart_cycle = restart_at[pass];
  first = -1;
  for (int i = 1; i < frame_log_at.size() && first < 0; i++)
    if (frame_log_at[i] > restart_cycle - 24 && frame_log_req[i][REQ_PRESET_BIT]
        && !frame_log_req[i-1][REQ_PRESET_BIT]) first = i;
  check(first >= 0, $sformatf("no preset request after restart %0d", pass + 1));
  if (first < 0) return;
  check(int'(frame_log_req[first][REQ_PIDX_LSB +: 2]) == index,
        $sformatf("blind pass %0d requests preset %0d, expected %0d", pass + 1,
                  frame_log_req[first][REQ_PIDX_LSB +: 2], index));
  check(frame_log_req[first][7:0] == 8'h00, $sformatf("blind request field %04h", frame_log_req[first]));

  // hold for BLIND_SLOTS first, then the preset for BLIND_SLOTS frames
  check(frame_log_at[first] - restart_cycle >= 7 * 12, $sformatf("blind preset %0d cycles after the restart",
                                                                  frame_log_at[first] - restart_cycle));
  frames = 0;
  for (int i = first; i < frame_log_at.size() && frame_log_req[i][REQ_PRESET_BIT]; i++) frames++;
  check(frames >= 7 && frames <= 9, $sformatf("blind preset sent in %0d frames, BLIND_SLOTS is 8", frames));
  check(first + frames < frame_log_at.size() && frame_log_req[first + frames] == 16'h0000,
        "no hold after the blind preset");
  $display("blind pass %0d: preset %0d from cycle %0d in %0d frames", pass + 1, index, frame_log_at[first], frames);
endtask

task automatic test_engine_fail_no_lock();
  logic [31:0] data;
  bit          reached;
  longint      start;
  longint      fail_time;

  #1;
  partner_defaults();
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.go_silent();
  rx_cycles(12 * 8);
  read_reg(REG_STATUS, data);
  check(!data[8], "still locked to a silent partner");
  write_reg(REG_LOCK_TIMER, 32'd1000);
  write_reg(REG_CNT_TIMEOUT, 0);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  frame_log_enable = 1;
  write_reg(REG_CTRL, 32'h01);                 // START, CLIMB_EN 0
  start = cycle;

  // first attempt, with lock held earlier in idle
  wait_restarts(1, 12 * 400, reached);
  check(reached, "no restart with a silent partner");
  if (!reached) return;
  fail_time = restart_at[0] - start;
  read_reg(REG_CNT_TIMEOUT, data);
  check(data == 4, $sformatf("CNT_TIMEOUT %0d at the engine failure, expected 4", data));
  check(restart_cause[0] == CAUSE_NO_LOCK, $sformatf("engine failure without lock recorded as cause %0d",
                                                      restart_cause[0]));
  check(fail_time >= 4 * 32 * 12 && fail_time <= (8 + 4 * 32 + 4) * 12 + 32,
        $sformatf("restart %0d cycles after START, expected about %0d", fail_time, (8 + 4 * 32) * 12));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_RESTART], "restart interrupt bit not set");

  // second attempt, blind pass first
  wait_restarts(2, 12 * 400, reached);
  check(reached, "no second restart with a silent partner");
  if (!reached) return;
  check(restart_cause[1] == CAUSE_NO_LOCK, $sformatf("second restart cause %0d", restart_cause[1]));
  rx_cycles(12 * 24);
  blind_pass_check(0, 0);
  blind_pass_check(1, 1);

  // recovery once the partner frames again
  u_partner.resume();
  fork partner_finish(); join_none
  wait_dut_state(SUP_MISSION, 12 * 600);
  read_reg(REG_STATUS, data);
  check(data[23:16] == 2, $sformatf("restart count %0d, expected 2", data[23:16]));
  check(data[6:4] == CAUSE_NO_LOCK, $sformatf("last cause %0d", data[6:4]));
endtask

// ENGINE FAILURE IN TRAINING

// The partner answers the climber's first request and then keeps its
// statuses, so the hold phase never sees not updated.
task automatic test_engine_fail_in_training();
  logic [31:0] data;
  logic [31:0] timeouts_before;
  int unsigned applied;
  longint      freeze_at;
  longint      delay;
  bit          reached;

  #1;
  partner_defaults();
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  write_reg(REG_REQ_TIMER, 32'h0001_0008);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_RESTART, 0);
  applied = u_partner.resp_applied;
  write_reg(REG_CTRL, 32'h11);                 // START, CLIMB_EN
  while (u_partner.resp_applied == applied) @(u_partner.resp_ev);
  u_partner.resp_frozen = 1;
  freeze_at = cycle;
  read_reg(REG_CNT_TIMEOUT, timeouts_before);
  $display("cycle %0d: partner statuses frozen at %02h", cycle, {u_partner.p_sts[3], u_partner.p_sts[2],
                                                                 u_partner.p_sts[1], u_partner.p_sts[0]});

  wait_restarts(1, 12 * 100, reached);
  check(reached, "no restart after the frozen statuses");
  if (!reached) return;
  delay = restart_at[0] - freeze_at;
  read_reg(REG_STATUS, data);
  check(data[6:4] == CAUSE_REQ_FAIL, $sformatf("restart cause %0d, expected request engine failed", data[6:4]));
  check(data[23:16] == 1, $sformatf("STATUS restart count %0d", data[23:16]));
  check(data[2:0] == SUP_TRAIN, $sformatf("supervisor in state %0d after the restart", data[2:0]));
  expect_reg(REG_CNT_RESTART, 32'd1, 32'hFFFF, "CNT_RESTART");
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_RESTART], "restart interrupt bit not set");
  read_reg(REG_CNT_TIMEOUT, data);
  check(data - timeouts_before == 2, $sformatf("CNT_TIMEOUT advanced by %0d, expected 2", data - timeouts_before));
  u_partner.resp_frozen = 0;

  // two expiries of 8 slots after the engine saw updated
  $display("restart %0d cycles after the freeze", delay);
  check(delay >= 15 * 12 && delay <= 21 * 12 + 24,
        $sformatf("restart %0d cycles after the freeze, expected (1 + 1) x 8 slots plus the reply", delay));
endtask

// ANSWER AT THE TIMER EXPIRY

// The partner's statuses follow a script by frame number (its tx_frames at
// the trailer): c(0) updated before block_end, so that init cannot end, all
// four not updated from there, c(-1) updated from answer_at and not updated
// again from release_at.
bit          script_on = 0;
int unsigned script_block_end = 0;
int unsigned script_answer = 0;
int unsigned script_release = 0;

function automatic void script_statuses(int unsigned frame);
  for (int t = 0; t < 4; t++) u_partner.p_sts[t] = STS_NOT_UPD;
  if (frame < script_block_end) u_partner.p_sts[TAP_C0] = STS_UPDATED;
  else if (frame >= script_answer && frame < script_release) u_partner.p_sts[TAP_CM1] = STS_UPDATED;
endfunction

// Each trailer sets the statuses of the next frame.
initial forever begin
  @(u_partner.tx_trailer_ev);
  if (script_on) script_statuses(u_partner.tx_frames);
end

typedef enum {MEET_INIT, MEET_SEND, MEET_HOLD, MEET_KEPT} meet_wait_t;

localparam int MEET_TIMEOUT = 3;        // REQ_TIMEOUT slots
localparam int MEET_GO = 16;            // GO access, cycles after the reference trailer
localparam int MEET_SAFE = 3;           // frame that ends init when another wait is met

int meet_won [4];
int meet_lost [4];

function automatic string meet_name(meet_wait_t target);
  case (target)
    MEET_INIT: return "init";
    MEET_SEND: return "send";
    MEET_HOLD: return "hold";
    default:   return "send with hold kept";
  endcase
endfunction

// The reset is released at the same point of a 12-cycle grid every time, so
// that only the partner's frame delay moves the slot ticks against its frames.
task automatic meet_reset();
  rx_rst_n = 1'b0;
  rx_cycles(6);
  do begin
    rx_cycles(1);
    #1;
  end while (cycle % 12 != 0);
  #(RX_PERIOD / 4.0);
  rx_rst_n = 1'b1;
endtask

// One software increment of c(-1) after a receive reset, so that it runs
// init. The met wait is answered in frame meet, counted from the reference
// trailer, and the other waits one frame after they start.
task automatic meet_point(input meet_wait_t target, input int shift, input int retries, input int phase);
  int          periods;
  int          meet;
  int          block;
  int          answer;
  int          release_at;
  int          waits;
  int          expect_retries;
  int unsigned first;
  longint      reference;
  longint      start;
  longint      end_at;
  logic [31:0] result;
  logic [31:0] timeouts;
  logic [31:0] retried;
  logic [31:0] base_timeouts;
  logic [31:0] base_retries;
  bit          failed;
  bit          won;
  string       what;

  periods = MEET_TIMEOUT * (retries + 1);
  script_on = 0;
  meet_reset();
  rx_cycles(4);
  write_reg(REG_REQ_TIMER, (32'(retries) << 16) | 32'(MEET_TIMEOUT));
  write_reg(REG_HOLD_CFG, 32'h0010_0801);                  // HOLD_MIN 1, the others at reset
  write_reg(REG_IRQ_ENABLE, 32'(1) << IRQ_SW_DONE);
  wait_dut_lock(12 * 40);
  read_reg(REG_CNT_TIMEOUT, base_timeouts);
  read_reg(REG_CNT_RETRY, base_retries);

  // schedule
  case (target)
    MEET_INIT: begin
      meet = MEET_SAFE + periods - 2 + shift;
      block = meet;
      answer = meet + 1;
      release_at = meet + 2;
    end
    MEET_HOLD: begin
      block = MEET_SAFE;
      answer = MEET_SAFE + 1;
      meet = answer + periods + shift;
      release_at = meet;
    end
    default: begin
      block = MEET_SAFE;
      meet = MEET_SAFE + periods + shift;
      answer = meet;
      release_at = meet + 1;
    end
  endcase
  @(u_partner.tx_trailer_ev);
  #1;
  reference = cycle;
  first = u_partner.tx_frames - 1;
  script_block_end = first + block;
  script_answer = first + answer;
  script_release = (target == MEET_KEPT) ? '1 : first + release_at;
  script_on = 1;
  script_statuses(u_partner.tx_frames);

  rx_cycles(MEET_GO - 3);
  write_reg(REG_SW_REQ, 32'h8000_0005);                    // GO, increment c(-1)
  start = cycle;
  while (irq !== 1'b1 && cycle - start < 12 * (3 * periods + 16)) rx_cycles(1);
  end_at = cycle;
  read_reg(REG_SW_RESULT, result);
  read_reg(REG_CNT_TIMEOUT, timeouts);
  read_reg(REG_CNT_RETRY, retried);
  timeouts -= base_timeouts;
  retried -= base_retries;
  failed = result[2:0] == RES_FAILED;
  what = $sformatf("phase %0d, %s met in frame %0d", phase, meet_name(target), meet);
  check(irq === 1'b1 && !result[8], $sformatf("%s: request not done after %0d cycles, SW_RESULT %08h", what,
                                               end_at - start, result));

  // The met wait is answered after its last re-arm, so it makes all its
  // retries, and its last expiry fails the request unless the answer comes
  // in or before that cycle. With the hold never released, a send that was
  // answered is followed by a hold that runs out too, and the result comes
  // a whole wait after the answer.
  if (target == MEET_KEPT) begin
    check(failed, $sformatf("%s: SW_RESULT %08h, expected failed", what, result));
    won = end_at - (reference + 12 * meet) > 6 * periods;
    waits = won ? 2 : 1;
  end else begin
    check(failed || result[2:0] == RES_UPDATED, $sformatf("%s: SW_RESULT %08h, expected updated or failed", what,
                                                          result));
    won = !failed;
    waits = 1;
  end
  expect_retries = retries * waits;
  check(timeouts == expect_retries + failed && retried == expect_retries,
        $sformatf("%s: SW_RESULT %0d, CNT_TIMEOUT %0d, CNT_RETRY %0d, expected %0d and %0d", what, result[2:0],
                  timeouts, retried, expect_retries + failed, expect_retries));
  if (won) meet_won[target]++;
  else meet_lost[target]++;
  $display("cycle %0d: %s (shift %0d): result %0d after %0d cycles, CNT_TIMEOUT %0d, CNT_RETRY %0d, answer %s",
           cycle, what, shift, result[2:0], end_at - start, timeouts, retried, won ? "won" : "lost");
endtask

// A wait's answer in the cycle its timer expires must win, and that expiry
// is counted neither as a timeout nor as a retry. Every request starts from
// a receive reset, so that it runs init. After each 12 requests the partner's
// frames move by one cycle against the slot ticks, and in every phase the
// answer of the met wait comes in each of three frames around its last
// expiry, so that in one phase of the 12 it meets the expiry.
task automatic test_engine_answer_at_expiry();
  int retries;

  retries = 0;
  void'($value$plusargs("RETRIES=%d", retries));
  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.resp_frozen = 1;

  for (int phase = 0; phase < 12; phase++) begin
    if (phase > 0) begin
      u_partner.delay_words(1);
      u_partner.wait_tx_frames(2);
    end
    for (int target = MEET_INIT; target <= MEET_KEPT; target++)
      for (int shift = -1; shift <= 1; shift++) meet_point(meet_wait_t'(target), shift, retries, phase);
  end

  // the answer must have won and lost in the sweep, or it never met the expiry
  for (int target = MEET_INIT; target <= MEET_KEPT; target++) begin
    $display("%s: answer won %0d, lost %0d", meet_name(meet_wait_t'(target)), meet_won[target], meet_lost[target]);
    check(meet_won[target] > 0 && meet_lost[target] > 0,
          $sformatf("%s: the answer won %0d and lost %0d times, so it never met the expiry",
                    meet_name(meet_wait_t'(target)), meet_won[target], meet_lost[target]));
  end
endtask

// HANDSHAKE COUNT

// CNT_HSHAKE and the climber's handshake count must equal the request edges
// that the partner received, and each edge must have been applied.
task automatic test_handshake_count();
  logic [31:0] data;
  logic [31:0] result;
  logic [31:0] counts;
  longint      start;
  int unsigned partner_edges;
  int          logged;

  #1;
  partner_defaults();
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  write_reg(REG_HCL_CFG, {14'd0, 10'd250, 8'd16});   // 16 windows keep the run short
  write_reg(REG_CNT_HSHAKE, 0);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  partner_edges = u_partner.resp_edges;
  start = cycle;
  write_reg(REG_CTRL, 32'h11);                 // START, CLIMB_EN

  forever begin
    rx_cycles(2000);
    read_reg(REG_HCL_RESULT, result);
    if (result[3:2] != HCL_RUNNING) break;
    if (cycle - start > 2800000) begin
      check(0, "climb never ended");
      return;
    end
  end
  read_reg(REG_CNT_HSHAKE, data);
  read_reg(REG_HCL_COUNT, counts);
  logged = edges_after(start);
  $display("HCL_RESULT %08h, HCL_COUNT %08h, CNT_HSHAKE %0d, partner edges %0d logged %0d, applied checks failed %0d",
           result, counts, data, u_partner.resp_edges - partner_edges, logged, unapplied);
  check(restart_at.size() == 0, "restart during the climb");
  check(logged > 4, $sformatf("only %0d request edges in a climb", logged));
  check(int'(data[15:0]) == logged, $sformatf("CNT_HSHAKE %0d, partner logged %0d request edges", data[15:0],
                                              logged));
  check(int'(counts[23:8]) == logged, $sformatf("HCL_COUNT handshakes %0d, partner logged %0d", counts[23:8],
                                                logged));
  check(int'(u_partner.resp_edges - partner_edges) == logged,
        $sformatf("partner counted %0d edges, its log shows %0d", u_partner.resp_edges - partner_edges, logged));
endtask

// BACKGROUND WINDOW ABORT

// A software restart in mission leaves a background window behind. The
// climber's first window must follow its preset handshake at once.
longint win_start_at = -1;
longint win_busy_fell_at = -1;
longint mission_fell_at = -1;
bit     watch_window = 0;

always @(posedge rx_clk) begin
  if (watch_window) begin
    if (mission_fell_at < 0 && !rx_mission) mission_fell_at = cycle;
    if (mission_fell_at >= 0 && win_busy_fell_at < 0 && !u_dut.u_eye_monitor.win_busy) win_busy_fell_at = cycle;
    if (mission_fell_at >= 0 && win_start_at < 0 && u_dut.u_eye_monitor.win_start) win_start_at = cycle;
  end
end

task automatic test_bg_abort();
  logic [31:0] data;
  logic [31:0] bg_height;
  longint      restart_write;
  longint      release_cycle;

  #1;
  partner_defaults();
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  write_reg(REG_EYE_CFG, 32'h0010_000A);        // n = 10, settle 16
  write_reg(REG_BG_CFG, 32'h0040_0008);         // 64 slots between windows
  write_reg(REG_CTRL, 32'h41);                  // START, BG_EN, CLIMB_EN 0
  fork partner_finish(); join_none
  wait_dut_state(SUP_MISSION, 40000);
  wait (u_partner.tx_mode == u_partner.PM_MISSION);

  // background window in flight
  forever begin
    read_reg(REG_STATUS, data);
    if (data[13]) break;
    if (cycle > 200000) begin
      check(0, "no background window started");
      return;
    end
    rx_cycles(16);
  end
  rx_cycles(20000);
  read_reg(REG_STATUS, data);
  check(data[13] && data[2:0] == SUP_MISSION, $sformatf("no background window 20,000 cycles later, status %08h", data));
  read_reg(REG_BG_HEIGHT, bg_height);
  write_reg(REG_CTRL, 32'h50);                  // CLIMB_EN, BG_EN
  write_reg(REG_IRQ_STATUS, 32'hFF);
  watch_window = 1;
  write_reg(REG_CTRL, 32'h52);                  // RESTART
  restart_write = cycle;

  wait (win_start_at >= 0 || cycle - restart_write > 150000);
  release_cycle = preset_release_at;
  $display("mission fell at %0d, eye busy fell at %0d, first climber window at %0d, preset released at %0d",
           mission_fell_at, win_busy_fell_at, win_start_at, release_cycle);
  check(mission_fell_at >= 0 && win_busy_fell_at >= 0 && win_busy_fell_at - mission_fell_at <= 2,
        "background window not aborted on leaving mission");
  check(win_start_at >= 0, "no climber window within 150,000 cycles of the restart");
  if (win_start_at < 0) return;
  check(release_cycle > restart_write && release_cycle < win_start_at,
        "no preset handshake between the restart and the first window");
  check(win_start_at - release_cycle <= 300,
        $sformatf("first window %0d cycles after the preset handshake", win_start_at - release_cycle));
  read_reg(REG_STATUS, data);
  check(data[6:4] == CAUSE_SOFTWARE && data[2:0] == SUP_TRAIN, $sformatf("status %08h after the restart", data));

  // an aborted window gives no done and keeps its results
  read_reg(REG_IRQ_STATUS, data);
  check(!data[IRQ_EYE_DONE] && !data[IRQ_LOW_EYE], $sformatf("IRQ_STATUS %02h after the abort", data));
  expect_reg(REG_BG_HEIGHT, bg_height, 32'hFFFF_FFFF, "BG_HEIGHT after the abort");
endtask

// SLOW PARTNER IN LOCAL DONE

task automatic test_slow_partner_done();
  logic [31:0] data;
  longint      start;
  longint      delay;
  bit          reached;

  #1;
  partner_defaults();
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  write_reg(REG_DONE_TIMER, 32'd64);
  write_reg(REG_CTRL, 32'h01);                  // START, CLIMB_EN 0
  wait_dut_state(SUP_LOCAL_DONE, 20000);

  // the partner trains on for four local-done timeouts
  rx_cycles(4 * 64 * 12);
  read_reg(REG_STATUS, data);
  check(data[2:0] == SUP_LOCAL_DONE, $sformatf("left local done while the partner frames, state %0d", data[2:0]));
  check(data[23:16] == 0 && restart_at.size() == 0, "restart while the partner frames");
  check(!data[9], "partner READY seen before it was sent");
  u_partner.set_ready(1);
  start = cycle;
  wait_dut_state(SUP_MISSION, 12 * 40);
  check(cycle - start >= 16 * 12, $sformatf("mission %0d cycles after READY, WAIT_SLOTS is 16", cycle - start));
  read_reg(REG_STATUS, data);
  check(data[9], "partner READY not reported");

  // second training, the partner falls silent in local done
  u_partner.set_ready(0);
  write_reg(REG_CTRL, 32'h02);                  // RESTART
  wait_restarts(1, 2000, reached);
  check(reached && restart_cause[0] == CAUSE_SOFTWARE, "software restart not seen");
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  u_partner.go_silent();
  wait (u_partner.tx_mode == u_partner.PM_SILENT);
  start = partner_frame_end_at;
  wait_restarts(2, 12 * 200, reached);
  check(reached, "no restart after the partner fell silent in local done");
  if (!reached) return;
  delay = restart_at[1] - start;
  $display("restart %0d cycles after the last partner frame", delay);
  check(restart_cause[1] == CAUSE_TIMER, $sformatf("restart cause %0d, expected the local-done timer",
                                                   restart_cause[1]));
  check(delay >= 63 * 12 && delay <= 66 * 12 + 24,
        $sformatf("restart %0d cycles after the last frame, DONE_TIMEOUT is 64 slots", delay));
  read_reg(REG_STATUS, data);
  check(data[2:0] == SUP_TRAIN, $sformatf("state %0d after the local-done restart", data[2:0]));
endtask

// LOCK LOST ON THE CLIMB'S PATH

// The blocked setting is the first step of the first move that the model's
// climb accepts on this channel, so the block lies on the path the climber
// takes from its best preset. The model's best preset comes from the result
// line.
task automatic read_climb_path(input string path, output int setting [4], output int best, output bit found);
  int    fd;
  string line;
  string kind;
  int    values [8];
  bit    in_move;
  int    first [4];
  found = 0;
  best = -1;
  in_move = 0;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(0, $sformatf("cannot read %s", path));
    return;
  end
  while ($fgets(line, fd)) begin
    if (line.len() == 0 || line.getc(0) == "#") continue;
    void'($sscanf(line, "%s", kind));
    if (kind == "step") begin
      if ($sscanf(line, "step %d %d %s %d %d %d %d", values[0], values[1], kind, values[2], values[3], values[4],
                  values[5]) != 7) check(0, $sformatf("unreadable trajectory line: %s", line));
      if (!in_move) for (int t = 0; t < 4; t++) first[t] = values[2+t];
      in_move = 1;
    end else begin
      in_move = 0;
      if (kind == "accept" && !found) begin
        setting = first;
        found = 1;
      end
      if (kind == "result") void'($sscanf(line, "result %d", best));
    end
  end
  $fclose(fd);
  check(found && best >= 0, $sformatf("no accepted move or no result line in %s", path));
endtask

int     blocked_arrivals = 0;
bit     blocked_watch = 0;
int     blocked_setting [4];
logic [27:0] partner_coef_seen = '0;

always @(posedge rx_clk) begin
  if (blocked_watch && partner_coef !== partner_coef_seen) begin
    bit same;
    same = 1;
    for (int t = 0; t < 4; t++) if (tap_of(partner_coef, t) != blocked_setting[t]) same = 0;
    if (same) begin
      blocked_arrivals++;
      $display("cycle %0d: partner applied the blocked setting", cycle);
    end
  end
  partner_coef_seen = partner_coef;
end

task automatic test_climb_block();
  string       path;
  int          best;
  bit          found;
  logic [31:0] data;
  logic [31:0] result;
  logic [31:0] counts;

  if (!$value$plusargs("TRAJECTORY=%s", path)) begin
    check(0, "+TRAJECTORY missing");
    return;
  end
  read_climb_path(path, blocked_setting, best, found);
  if (!found) return;
  #1;
  check(!u_afe.block_on, "+BLOCK_COEF given, the test takes its block from the trajectory");
  u_afe.block_coef = blocked_setting;
  u_afe.block_on = 1;
  $display("blocked partner setting %0d %0d %0d %0d, model best preset %0d", blocked_setting[0],
           blocked_setting[1], blocked_setting[2], blocked_setting[3], best);
  partner_defaults();
  power_on();
  poll_enable = 1;
  blocked_watch = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_LOSS, 0);
  write_reg(REG_CTRL, 32'h11);                 // START, CLIMB_EN
  fork partner_finish(); join_none

  // failed ends the wait early, the checks below then report it
  forever begin
    rx_cycles(STATE_POLL_CYCLES);
    read_reg(REG_STATUS, data);
    if (data[2:0] == SUP_MISSION || data[2:0] == SUP_FAILED || cycle > 7500000) break;
  end
  read_reg(REG_STATUS, data);
  read_reg(REG_HCL_RESULT, result);
  read_reg(REG_HCL_COUNT, counts);
  $display("final status %08h, HCL_RESULT %08h, HCL_COUNT %08h, partner %0d %0d %0d %0d, restart causes %s", data,
           result, counts, u_partner.pc[0], u_partner.pc[1], u_partner.pc[2], u_partner.pc[3],
           int_list(restart_cause));

  check(data[2:0] == SUP_MISSION, $sformatf("supervisor in state %0d, not mission", data[2:0]));
  check(blocked_arrivals >= 1, "the climb never reached the blocked setting, the test misses its subject");
  check(blocked_arrivals <= 1, $sformatf("blocked setting requested %0d times, at most once allowed",
                                         blocked_arrivals));
  check(int_list(restart_cause) == $sformatf("%0d", CAUSE_LOCK_LOSS),
        $sformatf("restart causes %s, expected one lost lock", int_list(restart_cause)));
  read_reg(REG_CNT_LOSS, data);
  check(data >= 1, "CNT_LOSS did not count the lost lock");
  check(result[3:2] == HCL_CONVERGED, $sformatf("climber stopped for reason %0d, not converged", result[3:2]));
  check(int'(result[1:0]) == best, $sformatf("best preset %0d, the model's is %0d", result[1:0], best));
  check(result[19:16] == 4'h0, $sformatf("lock-breaking preset mask %h, no preset breaks lock", result[19:16]));
  check(counts[7:0] <= 80, $sformatf("%0d windows, budget 80", counts[7:0]));
  check(counts[23:8] <= 250, $sformatf("%0d handshakes, budget 250", counts[23:8]));
  put_result($sformatf("climb_block windows %0d handshakes %0d blocked_arrivals %0d restarts %0d", counts[7:0],
                       counts[23:8], blocked_arrivals, restart_at.size()));
endtask

// PARTNER FALLBACK

// Our receive domain is held in reset, so our serializer sends PCS symbols
// and the partner, still training, sees no good frame. Its responder must
// fall back to its recovery preset after its FALLBACK_SLOTS, once, and our
// training must then reach mission against the recovery preset.
task automatic test_partner_fallback();
  logic [31:0] data;
  longint      released;
  realtime     released_time;
  realtime     limit;

  #1;
  partner_defaults();
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  check(u_partner.fallbacks == 0, "partner fell back while it received good frames");
  poll_enable = 0;
  rx_cycles(16);
  rx_rst_n = 1'b0;
  released = cycle;
  released_time = $realtime;
  wait (u_partner.fallbacks > 0 || cycle - released > 12 * (u_partner.fallback_slots + 100));
  check(u_partner.fallbacks == 1, $sformatf("%0d partner fallbacks while our frames were missing",
                                            u_partner.fallbacks));
  limit = (u_partner.fallback_slots + 4) * 12 * tx_period + 1344 * tx_period;
  check(u_partner.fallback_time - released_time <= limit && u_partner.fallback_time - released_time
        >= (u_partner.fallback_slots - 2) * 12 * tx_period, $sformatf("partner fell back %0t after our frames stopped",
                                                            u_partner.fallback_time - released_time));
  for (int t = 0; t < 4; t++) begin
    check(u_partner.pc[t] == u_partner.recovery_preset[t], $sformatf("partner tap %0d is %0d after the fallback", t,
                                                                     u_partner.pc[t]));
    check(u_partner.p_sts[t] == STS_NOT_UPD, $sformatf("partner tap %0d status %0d after the fallback", t,
                                                       u_partner.p_sts[t]));
  end
  rx_cycles(12 * 40);
  check(u_partner.fallbacks == 1, "a second partner fallback without a good frame between");

  rx_rst_n = 1'b1;
  rx_cycles(8);
  poll_enable = 1;
  wait_dut_lock(40000);
  u_partner.wait_good_frames(1);
  write_reg(REG_CTRL, 32'h01);                  // START, CLIMB_EN 0
  fork partner_finish(); join_none
  wait_dut_state(SUP_MISSION, 12 * 400);
  read_reg(REG_STATUS, data);
  check(data[23:16] == 0, $sformatf("%0d restarts after the partner fallback", data[23:16]));
  check(u_partner.fallbacks == 1, $sformatf("%0d partner fallbacks", u_partner.fallbacks));
  for (int t = 0; t < 4; t++)
    check(u_partner.pc[t] == u_partner.recovery_preset[t], $sformatf("partner tap %0d moved to %0d without a request",
                                                                     t, u_partner.pc[t]));
endtask

// OUR FALLBACK WITH A PARTNER REQUEST ON THE LINE

// Offsets and reset value of the fallback registers, from the register
// table of the specification.
localparam logic [11:0] FALLBACK_CFG_OFFSET    = 12'h03C;
localparam logic [11:0] RECOVERY_PRESET_OFFSET = 12'h054;
localparam logic [11:0] CNT_FALLBACK_OFFSET    = 12'h0EC;
localparam logic [31:0] RECOVERY_PRESET_RESET  = 32'h7C1E_7402;

// The partner's increment on c(+1) is served (or refused, with +INVALID=1
// while our coefficients are not valid), its reply is lost and the partner
// falls silent with the increment still on the line. Our responder must
// fall back FALLBACK_SLOTS slots after START, report not updated, and not
// serve the held increment again when frames return. A new edge is refused
// until the partner has set a preset.
task automatic test_fallback_held_request();
  logic [31:0] data;
  logic [15:0] field;
  int          invalid;
  int          result;
  int          slots;
  bit          ok;
  longint      started;
  longint      waited;

  invalid = 0;
  void'($value$plusargs("INVALID=%d", invalid));
  slots = 200;
  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  u_partner.hs_init(ok);
  check(ok, "partner init did not complete");
  if (!invalid) begin
    u_partner.hs_request(CMD_PRESET, 0, 1, result);
    check(result == RES_UPDATED, $sformatf("preset 1 request ended with %0d", result));
  end
  write_reg(FALLBACK_CFG_OFFSET, 32'(slots));
  write_reg(REG_RESTART_CFG, 32'd0);
  write_reg(CNT_FALLBACK_OFFSET, 32'd0);

  // the increment is received, its reply lost
  u_partner.rx_drop_next = 32'h7FFF_FFFF;
  field = 16'(REQ_INC) << 6;
  u_partner.tx_req = field;
  waited = cycle;
  forever begin
    read_reg(REG_RX_FIELDS, data);
    if (data[15:0] == field || cycle - waited > 12 * 40) break;
    rx_cycles(24);
  end
  check(data[15:0] == field, "our receiver never took the partner's increment");
  rx_cycles(12 * 4);
  read_reg(REG_LOCAL_COEF, data);
  if (invalid) check(data == 32'h0, $sformatf("LOCAL_COEF %08h with coefficients not valid", data));
  else check($signed(data[30:24]) == u_partner.preset_tab[1][3] + 1, $sformatf("increment not served, LOCAL_COEF %08h",
                                                                               data));

  // silence, training and the fallback
  u_partner.go_silent();
  rx_cycles(12 * 8);
  read_reg(REG_STATUS, data);
  check(!data[8], "still locked to a silent partner");
  write_reg(REG_CTRL, 32'h01);                  // START, CLIMB_EN 0
  started = cycle;
  forever begin
    read_reg(CNT_FALLBACK_OFFSET, data);
    if (data[15:0] != 0 || cycle - started > 12 * (slots + 100)) break;
    rx_cycles(12);
  end
  $display("fallback seen %0d cycles after START", cycle - started);
  check(data[15:0] == 1, $sformatf("CNT_FALLBACK %0d while the partner is silent", data[15:0]));
  check(cycle - started >= 12 * (slots - 2) && cycle - started <= 12 * (slots + 4),
        $sformatf("fallback %0d cycles after START, FALLBACK_SLOTS is %0d slots", cycle - started, slots));
  expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF after the fallback");
  expect_reg(REG_LOCAL_STS, 32'h100, 32'h1FF, "LOCAL_STS after the fallback");

  // frames return with the increment still on the line
  u_partner.rx_drop_next = 0;
  u_partner.resume();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(8);
  expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF with the increment held");
  expect_reg(REG_LOCAL_STS, 32'h100, 32'h1FF, "LOCAL_STS with the increment held");
  check(u_partner.status_of(u_partner.rx_sts, 3) == STS_NOT_UPD,
        $sformatf("partner sees c(+1) status %0d for its held increment", u_partner.status_of(u_partner.rx_sts, 3)));

  // a new edge is refused until a preset, then served
  u_partner.tx_req = 16'h0000;
  u_partner.wait_good_frames(4);
  u_partner.tx_req = field;
  u_partner.wait_good_frames(6);
  expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF after a new increment");
  check(u_partner.status_of(u_partner.rx_sts, 3) == STS_NOT_UPD,
        $sformatf("partner sees c(+1) status %0d for a new increment before a preset",
                  u_partner.status_of(u_partner.rx_sts, 3)));
  u_partner.tx_req = 16'h0000;
  u_partner.wait_good_frames(4);
  u_partner.hs_request(CMD_PRESET, 0, 2, result);
  check(result == RES_UPDATED, $sformatf("preset 2 request ended with %0d", result));
  u_partner.hs_request(CMD_INC, 3, 0, result);
  check(result == RES_UPDATED, $sformatf("increment after the preset ended with %0d", result));
  read_reg(REG_LOCAL_COEF, data);
  check($signed(data[30:24]) == u_partner.preset_tab[2][3] + 1 && $signed(data[14:8]) == u_partner.preset_tab[2][1],
        $sformatf("LOCAL_COEF %08h after preset 2 and an increment", data));
  expect_reg(CNT_FALLBACK_OFFSET, 32'd1, 32'hFFFF, "CNT_FALLBACK");
endtask

// PARTNER COMMAND AFTER OUR FALLBACK

// The partner has finished init and waits in ready. Its setting then breaks
// our lock (its responder frozen, so our blind presets cannot move it), and
// our responder falls back. The partner's next command never reaches us, so
// no status it receives may answer it and the command must end failed.
bit     reply_watch = 0;
int     false_replies = 0;

initial forever begin
  @(u_partner.rx_good_ev);
  if (reply_watch && u_partner.status_of(u_partner.rx_sts, 3) != STS_NOT_UPD) begin
    false_replies++;
    $display("cycle %0d: partner received c(+1) status %0d for a request we never received", cycle,
             u_partner.status_of(u_partner.rx_sts, 3));
  end
end

task automatic test_fallback_next_command();
  logic [31:0] data;
  int          result;
  int          slots;
  bit          ok;
  longint      started;

  slots = 300;
  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  u_partner.hs_init(ok);
  check(ok, "partner init did not complete");
  write_reg(FALLBACK_CFG_OFFSET, 32'(slots));
  write_reg(REG_RESTART_CFG, 32'd15);
  write_reg(CNT_FALLBACK_OFFSET, 32'd0);

  u_partner.resp_frozen = 1;
  for (int t = 0; t < 4; t++) u_afe.block_coef[t] = int'(u_partner.pc[t]);
  u_afe.block_on = 1;
  rx_cycles(12 * 8);
  read_reg(REG_STATUS, data);
  check(!data[8], "still locked through the blocked setting");
  write_reg(REG_CTRL, 32'h01);                  // START, CLIMB_EN 0
  started = cycle;
  forever begin
    read_reg(CNT_FALLBACK_OFFSET, data);
    if (data[15:0] != 0 || cycle - started > 12 * (slots + 100)) break;
    rx_cycles(12);
  end
  check(data[15:0] == 1, $sformatf("CNT_FALLBACK %0d with our receiver blocked", data[15:0]));
  expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF after the fallback");
  expect_reg(REG_LOCAL_STS, 32'h100, 32'h1FF, "LOCAL_STS after the fallback");

  reply_watch = 1;
  u_partner.hs_request(CMD_INC, 3, 0, result);
  reply_watch = 0;
  check(false_replies == 0, $sformatf("%0d partner frames answered a request we never received", false_replies));
  check(result == RES_FAILED, $sformatf("partner command ended with %0d, expected failed", result));
  expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF after the partner's command");
  u_afe.block_on = 0;
  u_partner.resp_frozen = 0;
endtask

// PARTNER STEP ACROSS OUR FALLBACK

// The partner knows our coefficients from a preset. Its setting then breaks
// our lock (its responder frozen), and just before our fallback it sends an
// increment whose first frames are lost. Once the block is released the
// increment arrives as an edge, which must be refused with not updated, so
// the partner's command ends failed. Its next preset is served, and steps
// after it.
task automatic test_fallback_step_refused();
  logic [31:0] data;
  int          result;
  int          slots;
  bit          ok;
  longint      started;
  int unsigned timeouts;

  slots = 200;
  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  u_partner.hs_init(ok);
  check(ok, "partner init did not complete");
  u_partner.hs_request(CMD_PRESET, 0, 1, result);
  check(result == RES_UPDATED, $sformatf("preset 1 request ended with %0d", result));
  write_reg(FALLBACK_CFG_OFFSET, 32'(slots));
  write_reg(REG_RESTART_CFG, 32'd15);
  write_reg(CNT_FALLBACK_OFFSET, 32'd0);

  u_partner.resp_frozen = 1;
  for (int t = 0; t < 4; t++) u_afe.block_coef[t] = int'(u_partner.pc[t]);
  u_afe.block_on = 1;
  write_reg(REG_CTRL, 32'h01);                  // START, CLIMB_EN 0
  started = cycle;

  // the increment goes out ten slots before the fallback
  timeouts = u_partner.timeouts;
  fork
    begin
      rx_cycles(12 * (slots - 10));
      u_partner.hs_request(CMD_INC, 3, 0, result);
    end
    begin
      forever begin
        read_reg(CNT_FALLBACK_OFFSET, data);
        if (data[15:0] != 0 || cycle - started > 12 * (slots + 100)) break;
        rx_cycles(12);
      end
      check(data[15:0] == 1, $sformatf("CNT_FALLBACK %0d with our receiver blocked", data[15:0]));
      expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF after the fallback");
      u_afe.block_on = 0;
      u_partner.resp_frozen = 0;
      $display("cycle %0d: fallback seen, block released", cycle);

      // the increment arrives as an edge and is refused
      started = cycle;
      forever begin
        read_reg(REG_RX_FIELDS, data);
        if (data[15:0] == 16'(REQ_INC) << 6 || cycle - started > 12 * 60) break;
        rx_cycles(12);
      end
      check(data[15:0] == 16'(REQ_INC) << 6, $sformatf("the increment never reached us, RX_FIELDS %08h", data));
      rx_cycles(12 * 4);
      expect_reg(REG_LOCAL_STS, 32'h100, 32'h1FF, "LOCAL_STS with the increment refused");
    end
  join
  check(result == RES_FAILED, $sformatf("partner increment across the fallback ended with %0d, expected failed",
                                        result));
  check(u_partner.timeouts - timeouts == 4, $sformatf("partner send timed out %0d times, expected 4",
                                                      u_partner.timeouts - timeouts));
  expect_reg(REG_LOCAL_COEF, RECOVERY_PRESET_RESET, 32'h7F7F_7F7F, "LOCAL_COEF after the refused increment");

  u_partner.hs_request(CMD_PRESET, 0, 1, result);
  check(result == RES_UPDATED, $sformatf("preset after the fallback ended with %0d", result));
  u_partner.hs_request(CMD_INC, 3, 0, result);
  check(result == RES_UPDATED, $sformatf("increment after the preset ended with %0d", result));
  read_reg(REG_LOCAL_COEF, data);
  check($signed(data[30:24]) == u_partner.preset_tab[1][3] + 1, $sformatf("LOCAL_COEF %08h after the preset and an increment",
                                                                     data));
endtask

// PARTNER FALLBACK WHILE OUR HOLD WAITS

// Runs one software request and returns SW_RESULT once busy falls.
task automatic software_request(input logic [31:0] command, input longint timeout_cycles, output logic [31:0] data);
  longint start;
  write_reg(REG_SW_REQ, command | 32'h8000_0000);
  start = cycle;
  forever begin
    rx_cycles(12);
    read_reg(REG_SW_RESULT, data);
    if (!data[8]) return;
    if (cycle - start > timeout_cycles) begin
      check(0, $sformatf("software request %08h still busy after %0d cycles", command, timeout_cycles));
      return;
    end
  end
endtask

// Once the partner serves the next request, every frame of ours is lost.
bit          drop_after_serve = 0;
int unsigned drop_after_serve_from = 0;

initial forever begin
  wait (drop_after_serve && u_partner.resp_applied != drop_after_serve_from);
  u_partner.rx_drop_next = 32'h7FFF_FFFF;
  drop_after_serve = 0;
  $display("cycle %0d: partner served the request, our frames lost from here", cycle);
end

// The partner serves our increment and then loses every frame of ours, so
// our hold never sees not updated. With the partner's FALLBACK_SLOTS above
// our wait bound (REQ_TIMEOUT x (REQ_RETRIES + 1) slots) the request must
// end failed before the partner falls back. With +EARLY=1 and a partner
// FALLBACK_SLOTS below that bound, the fallback's not updated ends our hold
// and the step is reported updated on a partner that holds its recovery
// preset, which is the hazard the bound avoids. That run passes when the
// hazard is seen.
task automatic test_fallback_in_hold();
  logic [31:0] data;
  logic [31:0] timeouts;
  int          early;
  int          preset;
  realtime     result_time;

  early = 0;
  preset = 0;
  void'($value$plusargs("EARLY=%d", early));
  void'($value$plusargs("PRESET=%d", preset));
  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  check(early ? u_partner.fallback_slots < 4 * 32 : u_partner.fallback_slots > 4 * 32 + 8,
        $sformatf("partner FALLBACK_SLOTS %0d on the wrong side of the wait bound", u_partner.fallback_slots));
  software_request(32'h0000_000C, 12 * 400, data);          // preset 0
  check(data[2:0] == RES_UPDATED, $sformatf("preset request ended with %0d", data[2:0]));
  read_reg(REG_CNT_TIMEOUT, timeouts);

  drop_after_serve_from = u_partner.resp_applied;
  drop_after_serve = 1;
  if (preset) software_request(32'h0000_002C, 12 * 400, data);   // preset 2
  else software_request(32'h0000_0007, 12 * 400, data);          // increment c(+1)
  result_time = $realtime;
  $display("cycle %0d: SW_RESULT %08h, partner fallbacks %0d, partner c(+1) %0d", cycle, data, u_partner.fallbacks,
           u_partner.pc[3]);
  if (early) begin
    check(u_partner.fallbacks == 1 && u_partner.fallback_time < result_time,
          "no partner fallback before the result, the hazard is not shown");
    check(data[2:0] == RES_UPDATED && u_partner.pc[1] == u_partner.recovery_preset[1]
          && u_partner.pc[3] == u_partner.recovery_preset[3],
          $sformatf("result %0d with partner c(-1) %0d c(+1) %0d, the hazard is not shown", data[2:0], u_partner.pc[1],
                    u_partner.pc[3]));
  end else begin
    check(data[2:0] == RES_FAILED, $sformatf("request ended with %0d, expected failed", data[2:0]));
    check(u_partner.fallbacks == 0, "partner fell back before our request failed");
    read_reg(REG_CNT_TIMEOUT, data);
    check(data - timeouts == 4, $sformatf("CNT_TIMEOUT advanced by %0d, expected 4", data - timeouts));
    wait (u_partner.fallbacks > 0 || $realtime - result_time > 12 * (u_partner.fallback_slots + 100) * tx_period);
    check(u_partner.fallbacks == 1, "partner never fell back");
  end
endtask

// STOP AT THE FAILED ENTRY

localparam int STOP_SWEEP = 40;         // STOP offsets tried around the failed entry
localparam int STOP_EARLY = 20;         // of which before the reference entry

// Returns 1 ps after rising edge `target` of the bench's edge count.
task automatic wait_edge(input longint target);
  #1;
  while (edge_count < target) begin
    @(posedge rx_clk);
    #1;
  end
endtask

// One START at slot phase `phase` (its access edge modulo 12) and, when
// stop_offset is not negative, a STOP with its access edge stop_offset
// cycles later. The failed interrupt is the only one enabled, so a rise of
// irq shows that failed was entered, and its edge dates the entry.
task automatic stop_trial(input int phase, input int stop_offset, input longint settle, output bit entered,
                          output longint entry);
  logic [31:0] status;
  logic [31:0] flags;
  logic [31:0] restarts;
  logic [31:0] data;
  bit          error;
  longint      start;
  string       what;

  what = (stop_offset < 0) ? $sformatf("phase %0d without STOP", phase)
                           : $sformatf("phase %0d, STOP %0d cycles after START", phase, stop_offset);

  // known state
  write_reg(REG_CTRL, 32'(1) << CTRL_STOP);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_RESTART, 32'd0);
  wait_edge(edge_count + 3);
  start = edge_count + 3;
  start += (phase - start % 12 + 12) % 12;
  check(irq === 1'b0, $sformatf("%s: irq %b before START", what, irq));
  apb_at(start, 1, REG_CTRL, 32'(1) << CTRL_START, data, error);

  // START clears the count
  for (int i = 0; i < 4; i++) begin
    read_reg(REG_STATUS, status);
    if (status[2:0] != SUP_IDLE) break;
  end
  check(status[2:0] == SUP_TRAIN && status[23:16] == 0 && !status[8],
        $sformatf("%s: STATUS %08h after START, expected training, count 0, no lock", what, status));

  if (stop_offset >= 0) apb_at(start + stop_offset, 1, REG_CTRL, 32'(1) << CTRL_STOP, data, error);
  wait_edge(start + settle);
  entered = irq_rise_edge > start;
  entry = entered ? irq_rise_edge - start : -1;

  // without STOP, failed holds until the STOP that ends the trial
  if (stop_offset < 0) begin
    read_reg(REG_STATUS, status);
    check(entered, $sformatf("%s: no failed interrupt within %0d cycles of START", what, settle));
    check(status[2:0] == SUP_FAILED, $sformatf("%s: state %0d, expected failed", what, status[2:0]));
    write_reg(REG_CTRL, 32'(1) << CTRL_STOP);
    rx_cycles(4);
  end

  // either failed was entered before the STOP, or the STOP came first
  read_reg(REG_STATUS, status);
  read_reg(REG_IRQ_STATUS, flags);
  read_reg(REG_CNT_RESTART, restarts);
  check(status[2:0] == SUP_IDLE, $sformatf("%s: state %0d after STOP, expected idle", what, status[2:0]));
  if (entered)
    check(status[23:16] == 1 && status[6:4] == CAUSE_NO_LOCK && flags[IRQ_FAILED] && restarts[15:0] == 1,
          $sformatf("%s: failed entered, then STATUS %08h, IRQ_STATUS %02h, CNT_RESTART %0d (expected count 1, %s",
                    what, status, flags, restarts, "cause 2, the failed flag and one restart)"));
  else
    check(status[23:16] == 0 && !flags[IRQ_FAILED] && restarts[15:0] == 0,
          $sformatf("%s: stopped before failed, then STATUS %08h, IRQ_STATUS %02h, CNT_RESTART %0d (expected %s",
                    what, status, flags, restarts, "count 0, no failed flag and no restart)"));
endtask

// MAX_RESTARTS is 0 and LOCK_TIMEOUT 4 slots with the partner silent, so the
// first restart (lock not acquired) enters failed on the fourth slot tick
// after START. For each of the 12 slot phases of the START, a trial without
// STOP dates the failed entry by irq, and STOP is then swept over 40 cycles
// around it. The first offset at which failed is entered has the STOP one
// cycle later than an offset at which it was not, so failed lasts exactly one
// cycle there. Every phase must show that boundary, at the same offset from
// the entry.
task automatic test_stop_at_failed_entry();
  logic [31:0] data;
  bit          entered;
  longint      entry;
  longint      reference [12];
  longint      boundary [12];
  int          met;
  int          failed_trials;
  int          stopped_trials;

  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  read_reg(REG_STATUS, data);
  check(data[2:0] == SUP_IDLE, $sformatf("state %0d at lock, expected idle", data[2:0]));

  u_partner.go_silent();
  for (int i = 0; i < 40 && data[8]; i++) begin
    rx_cycles(12);
    read_reg(REG_STATUS, data);
  end
  check(!data[8], "still locked to a silent partner");
  write_reg(REG_RESTART_CFG, 32'd0);
  write_reg(REG_LOCK_TIMER, 32'd4);
  write_reg(REG_HOLD_CFG, 32'h0010_0404);
  write_reg(REG_REQ_TIMER, 32'h0001_0020);
  write_reg(REG_IRQ_ENABLE, 32'(1) << IRQ_FAILED);

  met = 0;
  failed_trials = 0;
  stopped_trials = 0;
  for (int phase = 0; phase < 12; phase++) begin
    int first;
    bit ordered;

    stop_trial(phase, -1, 12 * 8, entered, reference[phase]);
    if (!entered) return;
    first = -1;
    ordered = 1;
    for (int offset = 0; offset < STOP_SWEEP; offset++) begin
      stop_trial(phase, int'(reference[phase]) - STOP_EARLY + offset, reference[phase] + 24, entered, entry);
      if (entered) begin
        failed_trials++;
        check(entry == reference[phase], $sformatf("phase %0d: failed entered %0d cycles after START, %0d without STOP",
                                                   phase, entry, reference[phase]));
        if (first < 0) first = offset;
      end else begin
        stopped_trials++;
        if (first >= 0) ordered = 0;
      end
    end
    check(ordered, $sformatf("phase %0d: a later STOP kept the supervisor out of failed", phase));
    boundary[phase] = first - STOP_EARLY;
    if (first > 0 && ordered) met++;
    else check(0, $sformatf("phase %0d: the STOP sweep never met the failed entry (first entry at sweep offset %0d)",
                            phase, first));
    $display("phase %0d: failed %0d cycles after START, first STOP that lets it in is %0d cycles from it", phase,
             reference[phase], boundary[phase]);
  end

  // one expiry per slot phase, the STOP boundary fixed against it
  reference.sort();
  for (int phase = 1; phase < 12; phase++)
    check(reference[phase] == reference[phase - 1] + 1,
          $sformatf("failed entries %0d and %0d cycles after START in neighbouring phases", reference[phase - 1],
                    reference[phase]));
  check(reference[0] > 3 * 12 && reference[11] <= 4 * 12 + 12,
        $sformatf("failed entered %0d to %0d cycles after START, LOCK_TIMEOUT is 4 slots", reference[0],
                  reference[11]));
  foreach (boundary[phase])
    check(boundary[phase] == boundary[0], $sformatf("phase %0d: STOP boundary %0d, phase 0 has %0d", phase,
                                                    boundary[phase], boundary[0]));
  $display("STOP sweep: %0d trials entered failed, %0d stopped first, failed for exactly one cycle in %0d of 12 phases",
           failed_trials, stopped_trials, met);
  check(met > 0, "the STOP sweep never met the failed entry");
endtask

// LOCK LOSS WHILE A PRESET IS ONLY OFFERED

localparam int OFFERED_HOLD_MIN     = 8;        // HOLD_CFG 0x00041808
localparam int OFFERED_BLIND_SLOTS  = 24;
localparam int OFFERED_LOCK_TIMEOUT = 80;       // LOCK_TIMER 0x50
localparam int OFFERED_REQ_TIMEOUT  = 64;       // REQ_TIMER 0x00030040

// Reads STATUS back to back until the restart count reaches `count`.
task automatic read_until_restart(input int count, input longint timeout_cycles, output logic [31:0] status,
                                  output bit reached);
  longint start;
  start = cycle;
  reached = 0;
  forever begin
    read_reg(REG_STATUS, status);
    if (int'(status[23:16]) >= count) begin
      reached = 1;
      return;
    end
    if (cycle - start > timeout_cycles) return;
  end
endtask

task automatic read_until_lock(input bit wanted, input longint timeout_cycles, output bit reached);
  logic [31:0] status;
  longint      start;
  start = cycle;
  reached = 0;
  forever begin
    read_reg(REG_STATUS, status);
    if (status[8] == wanted) begin
      reached = 1;
      return;
    end
    if (cycle - start > timeout_cycles) return;
  end
endtask

function automatic logic [15:0] preset_field(int index);
  logic [15:0] field;
  field = 16'h0000;
  field[REQ_PRESET_BIT] = 1'b1;
  field[REQ_PIDX_LSB +: 2] = 2'(index);
  return field;
endfunction

// The preset of a blind pass: the first at or after the recovery index
// outside the mask, or the index itself when all four are marked.
function automatic int blind_preset(int index, logic [3:0] mask);
  for (int k = 0; k < 4; k++) if (!mask[(index + k) % 4]) return (index + k) % 4;
  return index;
endfunction

// The climber's first preset of an attempt: the first outside the mask.
function automatic int first_scan_preset(logic [3:0] mask);
  for (int p = 0; p < 4; p++) if (!mask[p]) return p;
  return -1;
endfunction

// Positions in the partner's frame log where our request field leaves hold,
// for frames received after cycle `since`.
function automatic void request_starts(input longint since, output int starts [$]);
  starts = {};
  for (int i = 1; i < frame_log_at.size(); i++)
    if (frame_log_at[i] > since && frame_log_req[i] != 16'h0000 && frame_log_req[i-1] == 16'h0000)
      starts.push_back(i);
endfunction

function automatic int frames_carrying(int first);
  int count;
  count = 0;
  for (int i = first; i < frame_log_at.size() && frame_log_req[i] == frame_log_req[first]; i++) count++;
  return count;
endfunction

// A blind pass at preset 0 with the partner silent moves the recovery index
// to 1. STOP comes after the pass has ended and before the lock timer can
// restart training again, and clears the lock-breaking mask.
task automatic offered_index_setup();
  logic [31:0] status;
  bit          reached;
  longint      restart_seen;
  int          starts [$];

  u_partner.go_silent();
  read_until_lock(0, 12 * 20, reached);
  check(reached, "setup: still locked 20 slots after the partner fell silent");
  write_reg(REG_CTRL, 32'h01);                  // START, CLIMB_EN 0
  read_until_restart(1, 12 * (OFFERED_LOCK_TIMEOUT + 8), status, reached);
  check(reached && status[6:4] == CAUSE_NO_LOCK,
        $sformatf("setup: STATUS %08h, expected a restart for lock not acquired", status));
  restart_seen = cycle;
  rx_cycles(12 * (2 * OFFERED_BLIND_SLOTS + 12));
  write_reg(REG_CTRL, 32'(1) << CTRL_STOP);
  read_reg(REG_STATUS, status);
  check(status[2:0] == SUP_IDLE && status[23:16] == 1,
        $sformatf("setup: STATUS %08h after STOP, expected idle after one restart", status));
  request_starts(restart_seen - 24, starts);
  check(starts.size() == 1, $sformatf("setup: %0d requests from the blind pass, expected 1", starts.size()));
  if (starts.size() > 0)
    check(frame_log_req[starts[0]] == preset_field(blind_preset(0, 4'h0)),
          $sformatf("setup: blind pass sent %04h, expected preset 0 (%04h)", frame_log_req[starts[0]],
                    preset_field(0)));
  u_partner.resume();
  read_until_lock(1, 12 * 20, reached);
  check(reached, "setup: no lock 20 slots after the partner resumed");
  u_partner.wait_good_frames(2);
endtask

// START with the climber, a recovery index of 1 and an empty mask, and a
// lock loss before the request engine has taken the climber's first preset
// handshake: in init after START (+CASE=A, every partner marker damaged from
// the START), or in the hold part of a blind pass (+CASE=B, the partner silent
// until the lock-timeout restart, then framing until we lock, then damaged).
// No handshake has been taken, so the mask stays 0 and, after the blind pass
// at the recovery index, the climber starts its scan at preset 0.
task automatic test_lock_loss_offered_preset();
  string       which;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] result;
  logic [3:0]  mask;
  bit          reached;
  bit          mask_wrong;
  bit          field_wrong;
  longint      start_at;
  longint      first_restart_at;
  longint      loss_restart_at;
  longint      deadline;
  int          restarts;
  int          hold_frames;
  int          starts [$];
  int          blind_expected;
  int          climb_expected;

  which = "A";
  void'($value$plusargs("CASE=%s", which));
  if (which != "A" && which != "B") begin
    check(0, $sformatf("+CASE=%s, expected A or B", which));
    return;
  end
  #1;
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  u_partner.wait_good_frames(2);
  frame_log_enable = 1;

  // timers of both cases
  write_reg(REG_RESTART_CFG, 32'h0000_000F);
  write_reg(REG_HOLD_CFG, 32'h0004_1808);
  write_reg(REG_LOCK_TIMER, 32'h0000_0050);
  write_reg(REG_REQ_TIMER, 32'h0003_0040);
  write_reg(REG_EYE_CFG, 32'h0000_000A);

  // recovery index 1, partner at preset 2, mask empty
  offered_index_setup();
  software_request(32'h0000_002C, 12 * 400, data);
  check(data[2:0] == RES_UPDATED, $sformatf("setup: software preset 2 ended with %0d, expected updated", data[2:0]));
  for (int t = 0; t < 4; t++)
    check(u_partner.pc[t] == u_partner.preset_tab[2][t], $sformatf("setup: partner tap %0d at %0d, not preset 2", t,
                                                                   u_partner.pc[t]));
  expect_reg(REG_HCL_RESULT, 32'h0, 32'h000F_0000, "setup: lock-breaking mask before START");
  mask = 4'h0;
  blind_expected = blind_preset(1, mask);
  climb_expected = first_scan_preset(mask);

  if (which == "B") begin
    u_partner.go_silent();
    read_until_lock(0, 12 * 20, reached);
    check(reached, "case B: still locked 20 slots after the partner fell silent");
  end
  write_reg(REG_CNT_RESTART, 32'd0);
  write_reg(REG_CNT_LOSS, 32'd0);
  write_reg(REG_IRQ_STATUS, 32'hFF);

  if (which == "A") begin
    read_reg(REG_STATUS, status);
    check(status[8] && status[2:0] == SUP_IDLE, $sformatf("case A: STATUS %08h before START, expected idle in lock",
                                                          status));
    u_partner.corrupt_marker = 1;
    write_reg(REG_CTRL, 32'h11);                // START, CLIMB_EN
    start_at = cycle;
    read_until_restart(1, 12 * 20, status, reached);
    check(reached, "case A: no restart within 20 slots of START with every partner marker damaged");
    if (!reached) return;
    loss_restart_at = cycle;
    read_reg(REG_HCL_RESULT, result);
    u_partner.corrupt_marker = 0;
    restarts = 1;
    check(status[6:4] == CAUSE_LOCK_LOSS && status[2:0] == SUP_TRAIN,
          $sformatf("case A: STATUS %08h at the restart, expected training after lock lost (cause 3)", status));
    check(loss_restart_at - start_at < 12 * OFFERED_HOLD_MIN,
          $sformatf("case A: restart %0d cycles after START, after HOLD_MIN, so init may have ended",
                    loss_restart_at - start_at));
  end else begin
    write_reg(REG_CTRL, 32'h11);                // START, CLIMB_EN
    start_at = cycle;
    read_until_restart(1, 12 * (OFFERED_LOCK_TIMEOUT + 8), status, reached);
    check(reached, "case B: no restart within LOCK_TIMEOUT + 8 slots of START with the partner silent");
    if (!reached) return;
    first_restart_at = cycle;
    check(status[6:4] == CAUSE_NO_LOCK && status[2:0] == SUP_TRAIN,
          $sformatf("case B: STATUS %08h at the first restart, expected training after lock not acquired (cause 2)",
                    status));
    check(first_restart_at - start_at >= 12 * (OFFERED_LOCK_TIMEOUT - 1),
          $sformatf("case B: first restart %0d cycles after START, LOCK_TIMEOUT is %0d slots",
                    first_restart_at - start_at, OFFERED_LOCK_TIMEOUT));
    read_reg(REG_HCL_RESULT, result);
    check(result[19:16] == 4'h0, $sformatf("case B: HCL_RESULT %08h after the lock-timeout restart, mask %h, expected 0",
                                           result, result[19:16]));

    // lock inside the hold part of the blind pass, then lost there
    u_partner.resume();
    read_until_lock(1, 12 * (OFFERED_BLIND_SLOTS - 8), reached);
    check(reached, $sformatf("case B: no lock within %0d slots of the restart", OFFERED_BLIND_SLOTS - 8));
    if (!reached) return;
    u_partner.corrupt_marker = 1;
    read_until_restart(2, 12 * 12, status, reached);
    check(reached, "case B: no restart within 12 slots of damaging every partner marker in lock");
    if (!reached) return;
    loss_restart_at = cycle;
    read_reg(REG_HCL_RESULT, result);
    u_partner.corrupt_marker = 0;
    restarts = 2;
    check(status[6:4] == CAUSE_LOCK_LOSS && status[2:0] == SUP_TRAIN,
          $sformatf("case B: STATUS %08h at the second restart, expected training after lock lost (cause 3)", status));
    check(loss_restart_at - first_restart_at < 12 * OFFERED_BLIND_SLOTS,
          $sformatf("case B: lock lost %0d cycles into the blind pass, after its hold part of %0d slots",
                    loss_restart_at - first_restart_at, OFFERED_BLIND_SLOTS));
  end
  $display("cycle %0d: case %s, restart for lost lock %0d cycles after START, HCL_RESULT %08h", loss_restart_at, which,
           loss_restart_at - start_at, result);
  check(result[19:16] == mask, $sformatf("case %s: lock-breaking mask %h right after the lock-loss restart, expected %h",
                                         which, result[19:16], mask));

  // the mask through the blind pass, until the climber's first request
  mask_wrong = result[19:16] != mask;
  deadline = cycle + 12 * (2 * OFFERED_BLIND_SLOTS + OFFERED_HOLD_MIN + OFFERED_REQ_TIMEOUT + 24);
  forever begin
    rx_cycles(21);
    read_reg(REG_HCL_RESULT, result);
    if (result[19:16] != mask && !mask_wrong) begin
      mask_wrong = 1;
      check(0, $sformatf("case %s: lock-breaking mask %h %0d cycles after the lock-loss restart, expected %h", which,
                         result[19:16], cycle - loss_restart_at, mask));
    end
    request_starts(loss_restart_at, starts);
    if (starts.size() >= 2 || cycle > deadline) break;
  end

  // our request field held hold up to the loss
  hold_frames = 0;
  field_wrong = 0;
  foreach (frame_log_at[i]) begin
    if (frame_log_at[i] <= start_at || frame_log_at[i] > loss_restart_at) continue;
    hold_frames++;
    if (frame_log_req[i] != 16'h0000 && !field_wrong) begin
      field_wrong = 1;
      check(0, $sformatf("case %s: partner got request field %04h %0d cycles after START, before the lock loss", which,
                         frame_log_req[i], frame_log_at[i] - start_at));
    end
  end
  check(hold_frames >= 4, $sformatf("case %s: partner logged %0d frames of ours between START and the lock loss", which,
                                    hold_frames));

  // blind pass at the recovery index, then the climber's first preset
  check(starts.size() >= 2, $sformatf("case %s: %0d requests reached the partner in %0d cycles after the restart", which,
                                      starts.size(), cycle - loss_restart_at));
  if (starts.size() >= 1) begin
    check(frame_log_req[starts[0]] == preset_field(blind_expected),
          $sformatf("case %s: blind pass requests %04h, expected %04h (preset %0d)", which, frame_log_req[starts[0]],
                    preset_field(blind_expected), blind_expected));
    check(frame_log_at[starts[0]] - loss_restart_at >= 12 * (OFFERED_BLIND_SLOTS - 2),
          $sformatf("case %s: blind preset reached the partner %0d cycles after the restart, hold is %0d slots", which,
                    frame_log_at[starts[0]] - loss_restart_at, OFFERED_BLIND_SLOTS));
    check(frames_carrying(starts[0]) >= OFFERED_BLIND_SLOTS - 1 && frames_carrying(starts[0]) <= OFFERED_BLIND_SLOTS + 1,
          $sformatf("case %s: blind preset in %0d frames, BLIND_SLOTS is %0d", which, frames_carrying(starts[0]),
                    OFFERED_BLIND_SLOTS));
  end
  if (starts.size() >= 2)
    check(frame_log_req[starts[1]] == preset_field(climb_expected),
          $sformatf("case %s: climber's first request after the blind pass is %04h, expected %04h (preset %0d)", which,
                    frame_log_req[starts[1]], preset_field(climb_expected), climb_expected));

  // restart causes and counters
  read_reg(REG_STATUS, status);
  check(int'(status[23:16]) == restarts && status[6:4] == CAUSE_LOCK_LOSS && status[8],
        $sformatf("case %s: STATUS %08h at the climber's request, expected %0d restarts, last cause 3, lock", which,
                  status, restarts));
  expect_reg(REG_CNT_RESTART, 32'(restarts), 32'hFFFF, $sformatf("case %s: CNT_RESTART", which));
  expect_reg(REG_CNT_LOSS, 32'd1, 32'hFFFF, $sformatf("case %s: CNT_LOSS", which));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_RESTART] && data[IRQ_LOCK_LOSS], $sformatf("case %s: IRQ_STATUS %02h lacks restart or lock lost",
                                                            which, data));
endtask

// LOCK-BREAKING MASK AT STOP AND FAILED

localparam int CLEAR_BLOCKED   = 1;             // preset garbled by +BLOCK_COEF
localparam int CLEAR_STALE     = 12 * 8;        // half of HOLD_MIN (HOLD_CFG 0x00101010)
localparam int CLEAR_WINDOWS   = 12 * 10000;    // two preset windows with their handshakes
localparam int CLEAR_GAPS [4]  = '{2, 3, 4, 8};

// Two CTRL writes with access phases gap edges apart, driven on the APB
// pins by the register suite's write pair.
task automatic ctrl_pair(input logic [31:0] first, input int gap, input logic [31:0] second,
                         output longint first_edge);
  bit first_error;
  bit second_error;
  sync_edge();
  first_edge = edge_count + 8;                  // room for the bus model's last access to end
  apb_write_pair(first_edge, gap, REG_CTRL, first, REG_CTRL, second, first_error, second_error);
  check(!first_error && !second_error, $sformatf("CTRL writes %08h and %08h %0d edges apart: PSLVERR %b and %b",
                                                 first, second, gap, first_error, second_error));
endtask

// Waits for the mask to hold the blocked preset, for lock, and for a
// handshake after the lock that the partner follows with eight good frames of
// hold, so that no request of ours is on the line at the next command.
task automatic clear_trial_ready(input string what, output bit ready);
  logic [31:0] result;
  longint      start;
  int          seen;
  int unsigned good;
  int          holds;

  ready = 0;
  start = cycle;
  forever begin
    read_reg(REG_HCL_RESULT, result);
    if (result[19:16] == 4'(1 << CLEAR_BLOCKED)) break;
    if (cycle - start > CLEAR_WINDOWS) begin
      check(0, $sformatf("%s: lock-breaking mask %h after %0d cycles of training, expected %h from preset %0d", what,
                         result[19:16], cycle - start, 4'(1 << CLEAR_BLOCKED), CLEAR_BLOCKED));
      return;
    end
    rx_cycles(48);
  end

  read_until_lock(1, 12 * 200, ready);
  check(ready, $sformatf("%s: no lock within 200 slots of the mask reading %h", what, result[19:16]));
  if (!ready) return;

  // a handshake, then hold
  ready = 0;
  seen = edges.size();
  start = cycle;
  while (edges.size() == seen) begin
    if (cycle - start > CLEAR_WINDOWS) begin
      check(0, $sformatf("%s: no request reached the partner within %0d cycles of lock", what, CLEAR_WINDOWS));
      return;
    end
    rx_cycles(12);
  end
  good = u_partner.rx_good_count;
  holds = 0;
  start = cycle;
  while (holds < 8) begin
    if (cycle - start > 12 * 200) begin
      check(0, $sformatf("%s: the partner saw no 8 frames of hold in a row within 200 slots of a request", what));
      return;
    end
    rx_cycles(1);
    if (u_partner.rx_good_count != good) begin
      good = u_partner.rx_good_count;
      holds = (u_partner.rx_req == 16'h0000) ? holds + 1 : 0;
    end
  end
  ready = 1;
endtask

function automatic string request_name(request_edge_t entry);
  if (entry.preset) return $sformatf("preset %0d", entry.index);
  return $sformatf("tap %0d code %0d", entry.index, entry.code);
endfunction

// After a training start at edge `start_edge`: training (with the restart
// count cleared by START), a mask of 0 at once and at the climber's first
// request, and presets 0 and then 1 requested. Requests that reach the
// partner within CLEAR_STALE cycles were sent before the start and are left
// out.
task automatic clear_check(input string what, input longint start_edge, input bit count_cleared);
  logic [31:0]   status;
  logic [31:0]   result;
  request_edge_t requests [$];
  longint        start;
  bit            mask_wrong;

  read_reg(REG_STATUS, status);
  check(status[2:0] == SUP_TRAIN, $sformatf("%s: STATUS %08h after the start, expected training", what, status));
  if (count_cleared)
    check(status[23:16] == 0, $sformatf("%s: STATUS %08h after START, expected a restart count of 0", what, status));
  read_reg(REG_HCL_RESULT, result);
  mask_wrong = result[19:16] != 4'h0;
  check(!mask_wrong, $sformatf("%s: lock-breaking mask %h after the start, expected 0", what, result[19:16]));

  // the climber's first two requests
  start = cycle;
  forever begin
    requests = {};
    foreach (edges[i]) if (edges[i].at > start_edge + CLEAR_STALE) requests.push_back(edges[i]);
    if (requests.size() == 1 && !mask_wrong) begin
      read_reg(REG_HCL_RESULT, result);
      mask_wrong = result[19:16] != 4'h0;
      check(!mask_wrong, $sformatf("%s: lock-breaking mask %h at the climber's first request, expected 0", what,
                                   result[19:16]));
    end
    if (requests.size() >= 2) break;
    if (cycle - start > CLEAR_WINDOWS) begin
      check(0, $sformatf("%s: %0d requests reached the partner within %0d cycles of the start, expected 2", what,
                         requests.size(), CLEAR_WINDOWS));
      return;
    end
    rx_cycles(12);
  end
  check(requests[0].preset && requests[0].index == 0 && requests[1].preset && requests[1].index == 1,
        $sformatf("%s: the climber requested %s, then %s, expected preset 0, then preset 1", what,
                  request_name(requests[0]), request_name(requests[1])));
  $display("cycle %0d: %s, mask %h, requests %s and %s", cycle, what, result[19:16], request_name(requests[0]),
           request_name(requests[1]));
endtask

// Preset 1 breaks lock (+BLOCK_COEF), so the climber marks it and the mask
// reads 2 once training has recovered. Each trial then clears the mask by
// one of the ways below, which is followed within a few cycles by a training
// start, and the next training must measure every preset again:
//   +CASE=AUTO    STOP with AUTO in one write, AUTO starting at once
//   +CASE=STOP    STOP, then START 2, 3, 4 and 8 cycles later
//   +CASE=FAILED  a software RESTART above MAX_RESTARTS, which enters failed
//                 in the cycle after it takes effect, then START 2, 3, 4 and 8
//                 cycles after the RESTART
// A preset 1 handshake then breaks lock again and marks it for the next
// trial.
task automatic test_mask_clear_at_stop();
  string       which;
  string       what;
  logic [31:0] status;
  logic [31:0] data;
  longint      first_edge;
  int unsigned good;
  bit          ready;

  which = "STOP";
  void'($value$plusargs("CASE=%s", which));
  if (which != "AUTO" && which != "STOP" && which != "FAILED") begin
    check(0, $sformatf("+CASE=%s, expected AUTO, STOP or FAILED", which));
    return;
  end
  #1;
  check(u_afe.block_on, "no +BLOCK_COEF given to the front end");
  partner_defaults();
  for (int t = 0; t < 4; t++)
    check(u_afe.block_coef[t] == int'(u_partner.preset_tab[CLEAR_BLOCKED][t]),
          $sformatf("+BLOCK_COEF tap %0d is %0d, preset %0d has %0d", t, u_afe.block_coef[t], CLEAR_BLOCKED,
                    u_partner.preset_tab[CLEAR_BLOCKED][t]));
  power_on();
  poll_enable = 1;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  good = u_partner.rx_good_count;
  rx_cycles(12 * 4);
  check(u_partner.rx_good_count >= good + 2, $sformatf("%0d good frames at the partner in 4 slots of lock",
                                                       u_partner.rx_good_count - good));
  write_reg(REG_RESTART_CFG, 32'h0000_000F);
  write_reg(REG_HOLD_CFG, 32'h0010_1010);
  write_reg(REG_CTRL, 32'h11);                  // START, CLIMB_EN

  if (which == "AUTO") begin
    what = "STOP with AUTO";
    clear_trial_ready(what, ready);
    if (!ready) return;
    write_reg(REG_CTRL, 32'h1C);                // STOP, AUTO, CLIMB_EN
    #1;
    clear_check(what, write_edge[REG_CTRL], 0);
  end

  if (which == "STOP")
    foreach (CLEAR_GAPS[g]) begin
      what = $sformatf("STOP, START %0d cycles later", CLEAR_GAPS[g]);
      clear_trial_ready(what, ready);
      if (!ready) return;
      ctrl_pair(32'h14, CLEAR_GAPS[g], 32'h11, first_edge);      // STOP, then START, with CLIMB_EN
      clear_check(what, first_edge, 1);
    end

  if (which == "FAILED")
    foreach (CLEAR_GAPS[g]) begin
      what = $sformatf("failed, START %0d cycle%s after the entry", CLEAR_GAPS[g] - 1, (CLEAR_GAPS[g] == 2) ? "" : "s");
      clear_trial_ready(what, ready);
      if (!ready) return;

      // MAX_RESTARTS at the present count, so that one more restart fails
      read_reg(REG_STATUS, status);
      check(status[2:0] == SUP_TRAIN && status[23:16] < 15,
            $sformatf("%s: STATUS %08h before the RESTART, expected training below 15 restarts", what, status));
      write_reg(REG_RESTART_CFG, 32'(status[23:16]));
      write_reg(REG_IRQ_STATUS, 32'hFF);
      write_reg(REG_CNT_RESTART, 32'd0);
      ctrl_pair(32'h12, CLEAR_GAPS[g], 32'h11, first_edge);      // RESTART, then START, with CLIMB_EN
      read_reg(REG_IRQ_STATUS, data);
      check(data[IRQ_FAILED] && data[IRQ_RESTART], $sformatf("%s: IRQ_STATUS %02h, expected restart and failed", what,
                                                             data));
      expect_reg(REG_CNT_RESTART, 32'd1, 32'hFFFF, $sformatf("%s: CNT_RESTART", what));
      write_reg(REG_RESTART_CFG, 32'h0000_000F);
      clear_check(what, first_edge, 1);
    end
endtask

// TEST SELECTION

task automatic run_recovery_test(input string name);
  case (name)
    "lock_recovery":            test_lock_recovery();
    "engine_fail_no_lock":      test_engine_fail_no_lock();
    "engine_fail_in_training":  test_engine_fail_in_training();
    "engine_answer_at_expiry":  test_engine_answer_at_expiry();
    "handshake_count":          test_handshake_count();
    "bg_abort":                 test_bg_abort();
    "slow_partner_done":        test_slow_partner_done();
    "climb_block":              test_climb_block();
    "partner_fallback":         test_partner_fallback();
    "fallback_held_request":    test_fallback_held_request();
    "fallback_in_hold":         test_fallback_in_hold();
    "fallback_next_command":    test_fallback_next_command();
    "fallback_step_refused":    test_fallback_step_refused();
    "stop_at_failed_entry":     test_stop_at_failed_entry();
    "lock_loss_offered_preset": test_lock_loss_offered_preset();
    "mask_clear_at_stop":       test_mask_clear_at_stop();
    default:                    check(0, $sformatf("unknown test %s", name));
  endcase
endtask
