// CYCLE LIMITS

function automatic longint train_cycles(string name);
  case (name)
    "eye_match":     return 200000;
    "eye_edge20":    return 25000000;
    "converge":      return 4000000;
    "partner_max":   return 4000000;
    "closed_start":  return 4000000;
    "mission_power": return 3000000;
    default:         return 0;
  endcase
endfunction

// GATED ENABLES

// Activity counters of the gated enables, sampled on their own clocks.
bit          power_count = 0;
longint      rx_counted = 0;
longint      tx_counted = 0;
longint      deframer_active = 0;
longint      framer_active = 0;
longint      tree_active = 0;
longint      any_group_active = 0;
longint      group_active [14];

always @(posedge rx_clk) begin
  if (power_count) begin
    rx_counted++;
    if (u_dut.u_dfr_clock_gate.enable) deframer_active++;
    if (u_dut.u_eye_monitor.tree_enable) tree_active++;
    if (|u_dut.u_eye_monitor.group_enable) any_group_active++;
    for (int g = 0; g < 14; g++) if (u_dut.u_eye_monitor.group_enable[g]) group_active[g]++;
  end
end

always @(posedge tx_clk) begin
  if (power_count) begin
    tx_counted++;
    if (u_dut.u_framer.gate_enable) framer_active++;
  end
end

task automatic clear_power();
  rx_counted = 0;
  tx_counted = 0;
  deframer_active = 0;
  framer_active = 0;
  tree_active = 0;
  any_group_active = 0;
  for (int g = 0; g < 14; g++) group_active[g] = 0;
endtask

// COMMON STEPS

int eye_n = 10;
int eye_scale = 0;
int eye_settle = 16;
logic [13:0] eye_mask = 14'h3FFF;
longint record_rows = 0;                       // 0 for the whole window

function automatic longint dwell_period();
  return longint'(eye_settle) + (longint'(1) << (eye_n - 1 + eye_scale)) + 8;
endfunction

// Six edges of seven dwells, plus two on a closed eye.
function automatic longint window_cycles();
  return 44 * dwell_period();
endfunction

task automatic read_eye_plusargs();
  void'($value$plusargs("EYE_N=%d", eye_n));
  void'($value$plusargs("EYE_SCALE=%d", eye_scale));
  void'($value$plusargs("EYE_SETTLE=%d", eye_settle));
  void'($value$plusargs("EYE_MASK=%h", eye_mask));
  void'($value$plusargs("RECORD_ROWS=%d", record_rows));
endtask

function automatic logic [31:0] eye_cfg_word();
  return {8'd0, 8'(eye_settle), 6'd0, 2'(eye_scale), 3'd0, 5'(eye_n)};
endfunction

// Sets the partner driver before its reset ends, from +PRESET=p or
// +COEF=cm2,cm1,c0,cp1, so the whole record runs at one setting.
task automatic set_partner_setting();
  int preset;
  int value [4];
  string text;
  if ($value$plusargs("PRESET=%d", preset)) begin
    for (int t = 0; t < 4; t++) u_partner.pc[t] = u_partner.preset_tab[preset][t];
  end else if ($value$plusargs("COEF=%s", text)) begin
    if ($sscanf(text, "%d,%d,%d,%d", value[0], value[1], value[2], value[3]) != 4)
      check(0, $sformatf("bad +COEF=%s", text));
    else for (int t = 0; t < 4; t++) u_partner.pc[t] = 7'(value[t]);
  end
endtask

task automatic put_setup();
  string channel;
  longint seed;
  if (!$value$plusargs("CHANNEL=%s", channel)) channel = "benign";
  seed = 1;
  void'($value$plusargs("NOISE_SEED=%d", seed));
  put_result($sformatf("channel %s", channel));
  put_result($sformatf("seed %0d", seed));
  put_result($sformatf("build %0d %0d", BG_MONITOR, CM2_SEARCH));
endtask

task automatic put_eye_registers(input string prefix);
  logic [31:0] data;
  read_reg(REG_EYE_HEIGHT, data);
  put_result($sformatf("%seye_height %08h", prefix, data));
  read_reg(REG_EYE_CLOSED, data);
  put_result($sformatf("%seye_closed %08h", prefix, data));
  for (int k = 0; k < 3; k++) begin
    read_reg(REG_EYE_EDGE0 + 12'(4 * k), data);
    put_result($sformatf("%seye_edge%0d %08h", prefix, k, data));
  end
endtask

// Runs one software-owned window and waits for its done interrupt bit.
task automatic software_window(output bit done);
  logic [31:0] data;
  longint      start;
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_EYE_CFG, eye_cfg_word());
  write_reg(REG_EYE_MASK, {18'd0, eye_mask});
  u_afe.record_from = afe_edge + 1;
  u_afe.record_rows = record_rows > 0 ? record_rows : window_cycles() + 64;
  clear_power();
  power_count = 1;
  write_reg(REG_EYE_CMD, 32'h1);
  start = cycle;
  done = 0;
  rx_cycles(window_cycles() - 100);
  while (cycle - start < window_cycles() + 2000) begin
    read_reg(REG_IRQ_STATUS, data);
    if (data[IRQ_EYE_DONE]) begin
      done = 1;
      break;
    end
    rx_cycles(8);
  end
  power_count = 0;
  check(done, "eye window never finished");

  // A window powers only the lane groups it counts.
  for (int g = 0; g < 14; g++)
    check(eye_mask[g] || group_active[g] == 0,
          $sformatf("lane group %0d enabled in %0d cycles outside EYE_MASK %04h", g, group_active[g], eye_mask));
  put_result($sformatf("window_tree_active %0d of %0d", tree_active, rx_counted));
  read_reg(REG_STATUS, data);
  check(!data[13], "eye monitor still busy after its done interrupt");
endtask

// EYE MATCH

task automatic test_eye_match();
  bit done;
  read_eye_plusargs();
  #1;
  partner_defaults();
  u_afe.record_from = 64'h7FFF_FFFF_FFFF;
  set_partner_setting();
  power_on();
  open_results();
  check(u_afe.record_fd != 0, "no +AFE_RECORD file, the window cannot be replayed");
  wait_dut_lock(40000);
  rx_cycles(200);
  software_window(done);
  put_setup();
  put_result($sformatf("coef %0d %0d %0d %0d", tap_of(partner_coef, 0), tap_of(partner_coef, 1),
                       tap_of(partner_coef, 2), tap_of(partner_coef, 3)));
  put_result($sformatf("eye_cfg %0d %0d %0d %04h", eye_n, eye_scale, eye_settle, eye_mask));
  put_result($sformatf("start_row %0d", eye_start_row));
  put_result($sformatf("done %0d", done));
  put_eye_registers("");
  check(eye_starts == 1, $sformatf("%0d start commands seen", eye_starts));
endtask

// TRAINING WITH THE HILL CLIMBER

int          partner_maxima = 0;              // refusals with status maximum
int          partner_minima = 0;
logic [1:0]  partner_last_sts [4];

// Counts the partner's refusals as they first appear on each tap.
initial begin
  for (int t = 0; t < 4; t++) partner_last_sts[t] = STS_NOT_UPD;
  forever begin
    @(u_partner.resp_ev);
    for (int t = 0; t < 4; t++) begin
      if (u_partner.p_sts[t] != partner_last_sts[t]) begin
        if (u_partner.p_sts[t] == STS_MAXIMUM) partner_maxima++;
        if (u_partner.p_sts[t] == STS_MINIMUM) partner_minima++;
      end
      partner_last_sts[t] = u_partner.p_sts[t];
    end
  end
end

task automatic put_partner();
  put_result($sformatf("partner_coef %0d %0d %0d %0d", u_partner.pc[0], u_partner.pc[1], u_partner.pc[2],
                       u_partner.pc[3]));
  for (int p = 0; p < 4; p++)
    put_result($sformatf("partner_preset%0d %0d %0d %0d %0d", p, u_partner.preset_tab[p][0],
                         u_partner.preset_tab[p][1], u_partner.preset_tab[p][2], u_partner.preset_tab[p][3]));
  for (int t = 0; t < 4; t++)
    put_result($sformatf("partner_limit%0d %0d %0d", t, u_partner.lim_min[t], u_partner.lim_max[t]));
  put_result($sformatf("partner_sum_max %0d", u_partner.sum_max));
  put_result($sformatf("partner_refusals %0d %0d", partner_maxima + partner_minima, partner_maxima));
endtask

// Starts training with CLIMB_EN, waits for the climber's result and checks
// the partner against the reported preset and offsets.
task automatic train_with_climber(output logic [31:0] result, output logic [31:0] offsets,
                                  output logic [31:0] counts);
  logic [31:0] data;
  logic [31:0] fields;
  int unsigned edges_before;
  int          best;
  int          expected [4];
  longint      start;
  bit          done;

  read_eye_plusargs();
  wait_dut_lock(40000);
  wait_partner_lock(40000);
  u_partner.wait_good_frames(2);
  write_reg(REG_EYE_CFG, eye_cfg_word());
  write_reg(REG_EYE_MASK, {18'd0, eye_mask});
  write_reg(REG_IRQ_STATUS, 32'hFF);
  edges_before = u_partner.resp_edges;
  write_reg(REG_CTRL, 32'h11);                 // START, CLIMB_EN
  start = cycle;

  done = 0;
  while (!done) begin
    rx_cycles(4000);
    read_reg(REG_HCL_RESULT, result);
    done = result[3:2] != HCL_RUNNING;
    if ((cycle - start) % 100000 < 4100) begin
      read_reg(REG_HCL_COUNT, counts);
      read_reg(REG_TX_FIELDS, fields);
      read_reg(REG_STATUS, data);
      $display("cycle %0d: status %08h, HCL_RESULT %08h, HCL_COUNT %08h, TX_FIELDS %08h, partner %0d %0d %0d %0d",
               cycle, data, result, counts, fields, u_partner.pc[0], u_partner.pc[1], u_partner.pc[2],
               u_partner.pc[3]);
    end
  end
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_CLIMB_DONE], "hill climber done interrupt bit not set with its result");
  read_reg(REG_HCL_OFFSET, offsets);
  read_reg(REG_HCL_COUNT, counts);
  read_reg(REG_STATUS, data);
  put_setup();
  put_result($sformatf("eye_n %0d", eye_n));
  put_result($sformatf("done %0d", done));
  put_result($sformatf("hcl_result %08h", result));
  put_result($sformatf("hcl_offset %08h", offsets));
  put_result($sformatf("hcl_count %08h", counts));
  put_result($sformatf("restarts %0d", data[23:16]));
  put_result($sformatf("climb_cycles %0d", cycle - start));

  // Only the climber requests during a training without restarts, so every
  // edge the partner served is one of its handshakes.
  put_result($sformatf("partner_handshakes %0d",
                       data[23:16] == 0 ? int'(u_partner.resp_edges - edges_before) : -1));
  read_reg(REG_EYE_HEIGHT, data);
  put_result($sformatf("last_eye_height %08h", data));
  put_partner();

  best = result[1:0];
  for (int t = 0; t < 4; t++) expected[t] = u_partner.preset_tab[best][t];
  expected[0] += int'($signed(offsets[7:0]));
  expected[1] += int'($signed(offsets[15:8]));
  expected[3] += int'($signed(offsets[23:16]));
  for (int t = 0; t < 4; t++)
    check(u_partner.pc[t] == expected[t], $sformatf("partner tap %0d ends at %0d, preset %0d plus offsets gives %0d",
                                                    t, u_partner.pc[t], best, expected[t]));
  if (!CM2_SEARCH) check(offsets[7:0] == 0, "c(-2) offset without the c(-2) search");
  check(counts[7:0] <= 80, $sformatf("%0d windows", counts[7:0]));
  check(counts[23:8] <= 250, $sformatf("%0d handshakes", counts[23:8]));
endtask

// Measures the final setting in idle, so the model can replay it too.
task automatic final_window();
  bit done;
  write_reg(REG_CTRL, 32'h4);                  // STOP
  wait_dut_state(SUP_IDLE, 2000);
  rx_cycles(200);
  software_window(done);
  put_result($sformatf("coef %0d %0d %0d %0d", tap_of(partner_coef, 0), tap_of(partner_coef, 1),
                       tap_of(partner_coef, 2), tap_of(partner_coef, 3)));
  put_result($sformatf("eye_cfg %0d %0d %0d %04h", eye_n, eye_scale, eye_settle, eye_mask));
  put_result($sformatf("start_row %0d", eye_start_row));
  put_result($sformatf("window_done %0d", done));
  put_eye_registers("");
endtask

task automatic test_converge();
  logic [31:0] result;
  logic [31:0] offsets;
  logic [31:0] counts;
  #1;
  partner_defaults();
  u_afe.record_from = 64'h7FFF_FFFF_FFFF;
  power_on();
  open_results();
  check(u_afe.record_fd != 0, "no +AFE_RECORD file, the final window cannot be replayed");
  train_with_climber(result, offsets, counts);
  check(result[3:2] == HCL_CONVERGED, $sformatf("climber stopped for reason %0d", result[3:2]));
  final_window();
endtask

// The partner's limits are narrowed around its presets (preset 3 moved to
// c(-2) = 1 to stay inside them), so an increment of step 2 from a preset
// with c(-2) or c(+1) at 0 ends in maximum after one step.
task automatic test_partner_max();
  logic [31:0] result;
  logic [31:0] offsets;
  logic [31:0] counts;
  #1;
  partner_defaults();
  u_afe.record_from = 64'h7FFF_FFFF_FFFF;
  u_partner.preset_tab[3][0] = 1;
  u_partner.lim_min[0] = -1;
  u_partner.lim_max[0] = 1;
  u_partner.lim_min[1] = -12;
  u_partner.lim_max[1] = 0;
  u_partner.lim_min[3] = -4;
  u_partner.lim_max[3] = 1;
  power_on();
  open_results();
  train_with_climber(result, offsets, counts);
  check(partner_maxima > 0, "the partner never answered maximum");
endtask

// Every partner preset is a closed setting on the channel, so the climb
// starts at minimum height 0 and ranks settings by the closed-eye figure.
task automatic test_closed_start();
  logic [31:0] result;
  logic [31:0] offsets;
  logic [31:0] counts;
  int          presets [4][4];
  string       text;
  #1;
  partner_defaults();
  u_afe.record_from = 64'h7FFF_FFFF_FFFF;
  for (int p = 0; p < 4; p++) begin
    if ($value$plusargs($sformatf("START_PRESET%0d=%%s", p), text)) begin
      if ($sscanf(text, "%d,%d,%d,%d", presets[p][0], presets[p][1], presets[p][2], presets[p][3]) != 4)
        check(0, $sformatf("bad +START_PRESET%0d=%s", p, text));
      for (int t = 0; t < 4; t++) u_partner.preset_tab[p][t] = 7'(presets[p][t]);
    end else begin
      check(0, $sformatf("+START_PRESET%0d missing", p));
    end
  end
  power_on();
  open_results();
  train_with_climber(result, offsets, counts);
  check(result[15:8] > 0, "the climber ended with the eye still closed");
endtask

// MISSION POWER

function automatic real share(longint active, longint total);
  return total > 0 ? 100.0 * active / total : 100.0;
endfunction

// Checks and writes one measurement against a ceiling in percent.
task automatic put_power(input string what, input real ceiling);
  longint group_most;
  group_most = 0;
  for (int g = 0; g < 14; g++) if (group_active[g] > group_most) group_most = group_active[g];
  put_result($sformatf("active_%s cycles %0d deframer %.3f framer %.3f groups %.3f group_max %.3f tree %.3f",
                       what, rx_counted, share(deframer_active, rx_counted), share(framer_active, tx_counted),
                       share(any_group_active, rx_counted), share(group_most, rx_counted),
                       share(tree_active, rx_counted)));
  check(rx_counted > 0 && tx_counted > 0, $sformatf("%s: nothing measured", what));
  check(share(deframer_active, rx_counted) <= ceiling, $sformatf("%s: deframer gate above %.1f%%", what, ceiling));
  check(share(framer_active, tx_counted) <= ceiling, $sformatf("%s: framer gate above %.1f%%", what, ceiling));
  check(share(any_group_active, rx_counted) <= ceiling, $sformatf("%s: eye lane groups above %.1f%%", what, ceiling));
  check(share(tree_active, rx_counted) <= ceiling, $sformatf("%s: eye tree gate above %.1f%%", what, ceiling));
endtask

task automatic eye_busy(output bit busy);
  logic [31:0] status;
  read_reg(REG_STATUS, status);
  busy = status[13];
endtask

// Waits for the eye monitor's busy flag to reach a value, polling STATUS.
task automatic wait_eye_busy(input bit wanted, input longint timeout_cycles, output bit reached);
  longint start;
  bit     busy;
  start = cycle;
  reached = 0;
  while (cycle - start < timeout_cycles) begin
    eye_busy(busy);
    if (busy == wanted) begin
      reached = 1;
      return;
    end
  end
endtask

task automatic test_mission_power();
  int          background;
  int          windows;
  logic [31:0] data;
  bit          reached;
  background = 0;
  windows = 2;
  void'($value$plusargs("BG_EN=%d", background));
  void'($value$plusargs("BG_WINDOWS=%d", windows));
  read_eye_plusargs();
  #1;
  partner_defaults();
  power_on();
  open_results();
  put_setup();
  wait_dut_lock(40000);
  wait_partner_lock(40000);
  write_reg(REG_EYE_CFG, eye_cfg_word());
  write_reg(REG_BG_CFG, 32'h0040_0008);         // 64 slots between windows, low-eye threshold 8
  write_reg(REG_CTRL, background ? 32'h41 : 32'h01);
  fork partner_finish(); join_none
  wait_dut_state(SUP_MISSION, 200000);
  if (total_errors() > 0) return;
  wait (u_partner.tx_mode == u_partner.PM_MISSION);
  tx_cycles(48);
  check(rx_mission && tx_mission, $sformatf("rx_mission %0d tx_mission %0d", rx_mission, tx_mission));
  put_result($sformatf("bg_en %0d", background));

  if (background && BG_MONITOR) begin
    // Whole windows, from a rise of the busy flag to its fall, then whole
    // periods from one rise to the next.
    wait_eye_busy(0, 2000000, reached);
    clear_power();
    for (int w = 0; w < windows; w++) begin
      wait_eye_busy(1, 2000000, reached);
      check(reached, "no background window started in mission");
      if (!reached) return;
      power_count = 1;
      wait_eye_busy(0, 2000000, reached);
      power_count = 0;
      check(reached, "background window never ended");
      if (!reached) return;
    end
    put_power("windows", 7.0);
    clear_power();
    wait_eye_busy(1, 2000000, reached);
    power_count = 1;
    wait_eye_busy(0, 2000000, reached);
    wait_eye_busy(1, 2000000, reached);
    power_count = 0;
    put_power("period", 7.0);
    read_reg(REG_BG_HEIGHT, data);
    put_result($sformatf("bg_height %08h", data));
    check(data != 0, "BG_HEIGHT still 0 after background windows");
  end else begin
    clear_power();
    power_count = 1;
    rx_cycles(400000);
    power_count = 0;
    put_power("off", 0.0);
  end
  read_reg(REG_STATUS, data);
  check(data[2:0] == SUP_MISSION, $sformatf("left mission during the measurement, state %0d", data[2:0]));
endtask

// TEST SELECTION

task automatic run_train_test(input string name);
  case (name)
    "eye_match":     test_eye_match();
    "eye_edge20":    test_eye_match();
    "converge":      test_converge();
    "partner_max":   test_partner_max();
    "closed_start":  test_closed_start();
    "mission_power": test_mission_power();
    default:         check(0, $sformatf("unknown test %s", name));
  endcase
endtask
