// COMMON STEPS

// Mode of a case test: +MODE=dfe or +MODE=mlsd, MLSD by default where built.
function automatic bit case_mode();
  string mode;
  if ($value$plusargs("MODE=%s", mode)) return mode == "mlsd";
  return MLSD != 0;
endfunction

// Case of a test: +CASE=name, or the name the test carries.
function automatic string case_of(string fallback);
  string name;
  if ($value$plusargs("CASE=%s", name)) return name;
  return fallback;
endfunction

function automatic bit starts_with(string text, string prefix);
  return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
endfunction

function automatic string after(string text, string prefix);
  return text.substr(prefix.len(), text.len() - 1);
endfunction

function automatic int invalid_inside();
  int count = 0;
  for (int i = 0; i < u_case.words() - 1; i++) if (!u_case.valid[i]) count++;
  return count;
endfunction

// Longest run of invalid words with valid words on both sides, the first
// of equal ones.
task automatic find_gap(output int first, output int last);
  int i = 0;
  first = -1;
  last = -1;
  while (i < u_case.words() - 1) begin
    int j = i;
    while (j < u_case.words() - 1 && !u_case.valid[j]) j++;
    if (j > i && i > 0 && u_case.valid[j] && (first < 0 || j - i > last - first + 1)) begin
      first = i;
      last = j - 1;
    end
    i = j + 1;
  end
endtask

// Expected limit word of coefficient index c at reset, from the register table.
function automatic logic [31:0] limit_reset(int c);
  if (c == BEQ_COEF_L) return 32'h03FF_0000;
  if (c == BEQ_COEF_H1) return 32'h007F_0080;
  if (c == BEQ_FFE_PRE || c >= TAPS) return 32'h0;
  return 32'h01FF_0200;
endfunction

// Bits of a LIMIT word that hold the two limits of coefficient index c.
function automatic logic [31:0] limit_fields(int c);
  if (c == BEQ_COEF_H1) return 32'h00FF_00FF;
  if (c == BEQ_FFE_PRE || (c >= TAPS && c < BEQ_MAX_TAPS)) return 32'h0;
  return 32'h03FF_03FF;
endfunction

// Reset coefficient set: main tap 1.0, L 32 y LSBs, h1 0.
localparam int MAIN_RESET = 256;
localparam logic [31:0] GEAR_RESET = 32'h1800_00A6;  // MU_FAST 6, MU_SLOW 10, FAST_SETS 6144
localparam int LEVEL_RESET = 128;
localparam logic [31:0] ID_VALUE = 32'h4245_5110;  // "BEQ", version 1.0

function automatic int tap_reset(int t);
  return (t == BEQ_FFE_PRE) ? MAIN_RESET : 0;
endfunction

// Bits of ADAPT_MASK and LIMIT_FLAGS that the build has: every adapted
// coefficient, never the main tap.
function automatic logic [31:0] adapted_bits();
  logic [31:0] bits = '0;
  for (int c = 0; c < BEQ_COEFS; c++) if (c != BEQ_FFE_PRE && (c < TAPS || c >= BEQ_MAX_TAPS)) bits[c] = 1'b1;
  return bits;
endfunction

task automatic expect_reset_registers();
  u_apb.expect_read(BEQ_REG_ID, ID_VALUE);
  u_apb.expect_read(BEQ_REG_BUILD, 32'(LANES) | (32'(FFE_POST) << 8) | (32'(MLSD != 0) << 12) | (32'(TAPS) << 16));
  u_apb.expect_read(BEQ_REG_CTRL, 32'h1);
  u_apb.expect_read(BEQ_REG_MODE, {31'd0, MODE_RESET});
  u_apb.expect_read(BEQ_REG_STATUS, {31'd0, MODE_RESET});
  u_apb.expect_read(BEQ_REG_DROP_COUNT, 32'h0);
  u_apb.expect_read(BEQ_REG_COMMIT, 32'h0);
  u_apb.expect_read(BEQ_REG_ADAPT_CTRL, 32'h0);
  u_apb.expect_read(BEQ_REG_ADAPT_GEAR, GEAR_RESET);
  u_apb.expect_read(BEQ_REG_ADAPT_MASK, 32'h0);
  u_apb.expect_read(BEQ_REG_ADAPT_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  u_apb.expect_read(BEQ_REG_SETTLE_CTRL, 32'd64);
  u_apb.expect_read(BEQ_REG_MON_CTRL, 32'h0000_AA00);
  for (int t = 0; t <= BEQ_MAX_TAPS - 1; t++)
    u_apb.expect_read(tap_address(t), (t == BEQ_FFE_PRE && t < TAPS) ? 32'(MAIN_RESET) : 32'd0);
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(LEVEL_RESET));
  u_apb.expect_read(BEQ_REG_H1, 32'd0);
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_IRQ_ENABLE, 32'h0);
  u_apb.expect_read(BEQ_REG_MSE, 32'h0);
  u_apb.expect_read(BEQ_REG_DISAGREE, 32'h0);
  u_apb.expect_read(BEQ_REG_MSE_THR, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_MON_STATUS, 32'h0);
  for (int c = 0; c < BEQ_COEFS; c++) u_apb.expect_read(BEQ_REG_LIMIT0 + 12'(4 * c), limit_reset(c));
  check(irq === 1'b0, $sformatf("irq %b with the reset registers", irq));
endtask

// APB accesses of the loaded case
function automatic int case_writes(logic [11:0] address, logic [31:0] mask, logic [31:0] value);
  int count = 0;
  foreach (u_case.apb_edge[i])
    if (u_case.apb_write[i] && u_case.apb_addr[i] == address && (u_case.apb_data[i] & mask) == value) count++;
  return count;
endfunction

function automatic int case_reads(logic [11:0] address);
  int count = 0;
  foreach (u_case.apb_edge[i]) if (!u_case.apb_write[i] && u_case.apb_addr[i] == address) count++;
  return count;
endfunction

// Edge of the first LIMIT write of the loaded case, -1 without one.
function automatic int case_first_limit_write();
  foreach (u_case.apb_edge[i])
    if (u_case.apb_write[i] && u_case.apb_addr[i] >= BEQ_REG_LIMIT0 && u_case.apb_addr[i] < BEQ_REG_LIMIT0 + 12'(4 * BEQ_COEFS))
      return u_case.apb_edge[i];
  return -1;
endfunction

// Edge of the first access of one kind to an address after an edge, -1
// without one. An edge of -1 looks from the first access of the case.
function automatic int case_access_after(logic [11:0] address, bit write, int after);
  if (after < -1) return -1;
  foreach (u_case.apb_edge[i])
    if (u_case.apb_edge[i] > after && u_case.apb_write[i] == write && u_case.apb_addr[i] == address)
      return u_case.apb_edge[i];
  return -1;
endfunction

// Value of a register of the loaded case as logic sees it at the edge of
// word w, from its reset value and the case's writes before that edge.
function automatic logic [31:0] case_register_at(logic [11:0] address, logic [31:0] reset, int w);
  logic [31:0] value = reset;
  int          last = -1;
  foreach (u_case.apb_edge[i])
    if (u_case.apb_write[i] && u_case.apb_addr[i] == address && u_case.apb_edge[i] < w && u_case.apb_edge[i] >= last) begin
      value = u_case.apb_data[i];
      last = u_case.apb_edge[i];
    end
  return value;
endfunction

function automatic bit case_freeze_at(int w);
  bit value = 0;
  foreach (u_case.freeze_word[i]) if (u_case.freeze_word[i] <= w) value = u_case.freeze_value[i];
  return value;
endfunction

function automatic bit case_adaptation_word(int w);
  logic [31:0] control = case_register_at(BEQ_REG_ADAPT_CTRL, 32'h0, w);
  return u_case.valid[w] && !case_freeze_at(w) && control[0];
endfunction

// Adaptation words whose lane 0 is sampled and follows reset (first) or
// invalid words (after a gap).
task automatic lane0_restarts(output int first, output int after_gap);
  int valid_before = 0;
  first = 0;
  after_gap = 0;
  for (int w = 0; w < u_case.words(); w++) begin
    if (!u_case.valid[w]) continue;
    if (valid_before % 16 == 0 && case_adaptation_word(w)) begin
      if (valid_before == 0) first++;
      else if (!u_case.valid[w - 1]) after_gap++;
    end
    valid_before++;
  end
endtask

// Expected sets whose h1 sits at a limit written for it while its mask bit
// is 0.
function automatic int h1_sets_at_limit();
  int count = 0;
  foreach (u_case.eset_word[s]) begin
    logic [31:0] limits = case_register_at(BEQ_REG_LIMIT0 + 12'(4 * BEQ_COEF_H1), limit_reset(BEQ_COEF_H1),
                                           u_case.eset_word[s]);
    logic [31:0] mask = case_register_at(BEQ_REG_ADAPT_MASK, 32'h0, u_case.eset_word[s]);
    int lower = int'($signed(limits[7:0]));
    int upper = int'($signed(limits[23:16]));
    if (limits == limit_reset(BEQ_COEF_H1) || mask[BEQ_COEF_H1]) continue;
    if (u_case.eset_h1(s) == lower || u_case.eset_h1(s) == upper) count++;
  end
  return count;
endfunction

function automatic bit case_starts_from_reset_set();
  for (int t = 0; t < TAPS; t++) if (u_case.set_tap(0, t) != tap_reset(t)) return 0;
  return u_case.set_level(0) == LEVEL_RESET && u_case.set_h1(0) == 0;
endfunction

// CASE TESTS

task automatic test_agree(input string name, input bit mlsd_mode);
  agree(name, mlsd_mode);
endtask

task automatic test_gap();
  load_case(case_of("gap"));
  if (invalid_inside() == 0) fail_now("gap case has no invalid word before its last one");
  agree(case_name, case_mode());
endtask

task automatic test_set_change();
  load_case(case_of("set_change"));
  if (u_case.sets() < 2) fail_now("set change case has a single set line");
  agree(case_name, case_mode());
endtask

// Counts symbol errors of both detectors against the transmitted levels
// and checks the MLSD gain target.
task automatic test_gain(input string name);
  int h1_min = 127;
  agree(name, 1'b1);
  for (int s = 0; s < u_case.sets(); s++) if (u_case.set_h1(s) < h1_min) h1_min = u_case.set_h1(s);
  check_gain(name, h1_min);
endtask

// The same with adaptation running, h1 taken from the expected sets.
task automatic test_gain_adapt(input string name);
  int h1_min = 127;
  load_case(name);
  if (u_case.mode != 1) fail_now("gain case not in MLSD mode");
  adapt(name);
  foreach (u_case.eset_word[i]) if (u_case.eset_h1(i) < h1_min) h1_min = u_case.eset_h1(i);
  check_gain(name, h1_min);
endtask

task automatic check_gain(input string name, input int h1_min);
  real ratio;
  ratio = (dfe_symbols > 0) ? real'(dfe_port_symbol_errors) / real'(dfe_symbols) : 1.0;
  $display("gain %s: DFE %0d errors in %0d symbols (ratio %.3e), MLSD %0d errors, MLSD/DFE %.3f, h1 %0d/128", name,
           dfe_port_symbol_errors, dfe_symbols, ratio, mlsd_port_symbol_errors,
           dfe_port_symbol_errors > 0 ? real'(mlsd_port_symbol_errors) / real'(dfe_port_symbol_errors) : 0.0, h1_min);
  check(dfe_port_symbol_errors == dfe_model_symbol_errors && mlsd_port_symbol_errors == mlsd_model_symbol_errors,
        $sformatf("error counts differ from the model: DFE %0d/%0d, MLSD %0d/%0d", dfe_port_symbol_errors,
                  dfe_model_symbol_errors, mlsd_port_symbol_errors, mlsd_model_symbol_errors));
  check(mlsd_symbols == dfe_symbols, $sformatf("MLSD counted %0d symbols, DFE %0d", mlsd_symbols, dfe_symbols));
  // SLIDING-BLOCK LOSS
  check(u_case.viterbi_errors >= 0, "the case gives no whole-record Viterbi error count");
  $display("loss %s: MLSD %0d errors, whole-record Viterbi %0d errors", name, mlsd_port_symbol_errors,
           u_case.viterbi_errors);
  if (u_case.viterbi_errors >= 100)
    check(10 * mlsd_port_symbol_errors <= 11 * u_case.viterbi_errors,
          $sformatf("MLSD %0d symbol errors, over 10%% above the whole-record Viterbi's %0d", mlsd_port_symbol_errors,
                    u_case.viterbi_errors));

  // GAIN
  check(dfe_port_symbol_errors >= 100,
        $sformatf("%0d DFE symbol errors, fewer than the 100 that the gain target needs", dfe_port_symbol_errors));
  check(mlsd_port_symbol_errors <= dfe_port_symbol_errors,
        $sformatf("MLSD %0d symbol errors, more than the DFE's %0d", mlsd_port_symbol_errors, dfe_port_symbol_errors));
  // h1 >= 0.4 is 52/128 or more
  if (h1_min >= 52 && ratio <= 1.0e-3)
    check(2 * mlsd_port_symbol_errors <= dfe_port_symbol_errors,
          $sformatf("MLSD %0d symbol errors, more than half the DFE's %0d at h1 %0d/128", mlsd_port_symbol_errors,
                    dfe_port_symbol_errors, h1_min));
endtask

// ADAPTATION CASES
// Each test first checks that its case exercises what the test is named for.

task automatic test_adapt(input string name, input int mode);
  load_case(name);
  if (mode >= 0 && u_case.mode != mode) fail_now($sformatf("case %s is in mode %0d, the test wants %0d", name, u_case.mode, mode));
  if (case_writes(BEQ_REG_ADAPT_CTRL, 32'h1, 32'h1) == 0) fail_now("case never enables the adaptation");
  if (u_case.eset_word.size() < 2) fail_now("case expects no change of the active set");
  adapt(name);
endtask

task automatic test_conv(input string name);
  load_case(name);
  if (u_case.target_log2 < 0) fail_now("convergence case without a target line");
  if (!case_starts_from_reset_set()) fail_now("convergence case does not start from the reset coefficients");
  adapt(name);
endtask

task automatic test_adapt_named(input string name);
  string problem = "";
  load_case(case_of(name));
  case (name)
    "adapt_freeze": begin
      int raised = 0;
      foreach (u_case.freeze_value[i]) if (u_case.freeze_value[i]) raised++;
      if (raised == 0) problem = "no freeze line raises adapt_freeze";
    end
    "adapt_commit":
      if (case_writes(BEQ_REG_COMMIT, 32'h3, 32'h1) == 0) problem = "no COMMIT write in the stream";
    "adapt_limits": begin
      int limits = 0;
      for (int c = 0; c < BEQ_COEFS; c++) limits += case_writes(BEQ_REG_LIMIT0 + 12'(4 * c), 32'h0, 32'h0);
      if (limits == 0) problem = "no LIMIT write";
      else if (case_writes(BEQ_REG_COMMIT, 32'h3, 32'h1) == 0) problem = "no commit loads the written limits";
      else if (case_reads(BEQ_REG_LIMIT_FLAGS) == 0) problem = "LIMIT_FLAGS never read";
    end
    "adapt_cold30":
      if (!case_starts_from_reset_set()) problem = "case does not start from the reset coefficients";
    "adapt_mode_switch":
      if (case_writes(BEQ_REG_MODE, 32'h1, 32'h0) == 0 || case_writes(BEQ_REG_MODE, 32'h1, 32'h1) == 0)
        problem = "MODE not written both ways";
    "adapt_gap":
      if (invalid_inside() == 0) problem = "no invalid word before the last one";
    "adapt_monitor":
      if (case_writes(BEQ_REG_MON_CTRL, 32'h1, 32'h1) == 0 || case_reads(BEQ_REG_MSE) == 0
          || case_reads(BEQ_REG_DISAGREE) == 0)
        problem = "monitor not enabled, or MSE or DISAGREE never read";
    "adapt_gear":
      if (case_writes(BEQ_REG_ADAPT_GEAR, 32'h0, 32'h0) == 0) problem = "no ADAPT_GEAR write";
    "adapt_reset_coef":
      if (case_writes(BEQ_REG_COMMIT, 32'h2, 32'h2) == 0) problem = "no coefficient reset";
    "adapt_limit_below": begin
      int limit_edge = case_first_limit_write();
      if (limit_edge < 0) problem = "no LIMIT write";
      else if (case_access_after(BEQ_REG_COMMIT, 1'b1, limit_edge) < 0) problem = "no COMMIT after the LIMIT write";
      else if (case_access_after(BEQ_REG_LIMIT_FLAGS, 1'b0, case_access_after(BEQ_REG_COMMIT, 1'b1, limit_edge)) < 0)
        problem = "LIMIT_FLAGS not read after the commit";
      else if (case_access_after(BEQ_REG_LIMIT0 + 12'(4 * BEQ_COEF_L), 1'b0, limit_edge) < 0)
        problem = "LIMIT of L not read while the limit is a shadow";
    end
    "adapt_commit_beyond": begin
      int coefficient_writes = case_writes(BEQ_REG_LEVEL, 32'h0, 32'h0) + case_writes(BEQ_REG_H1, 32'h0, 32'h0);
      for (int t = 0; t < TAPS; t++) coefficient_writes += case_writes(tap_address(t), 32'h0, 32'h0);
      if (coefficient_writes == 0) problem = "no coefficient write";
      else if (case_first_limit_write() < 0) problem = "no LIMIT write";
      else if (case_writes(BEQ_REG_COMMIT, 32'h3, 32'h1) == 0) problem = "no COMMIT write";
      else if (case_reads(BEQ_REG_LIMIT_FLAGS) == 0) problem = "LIMIT_FLAGS never read";
    end
    "adapt_commit_beyond_update": begin
      int tap_writes = 0;
      for (int t = 0; t < TAPS; t++) tap_writes += case_writes(tap_address(t), 32'h0, 32'h0);
      if (tap_writes == 0) problem = "no TAP write";
      else if (case_writes(BEQ_REG_COMMIT, 32'h3, 32'h1) == 0) problem = "no COMMIT write";
      else if (case_writes(BEQ_REG_ADAPT_CTRL, 32'h70, 32'h0) == case_writes(BEQ_REG_ADAPT_CTRL, 32'h0, 32'h0))
        problem = "U is 1, so every update edge is a set boundary";
    end
    "adapt_phase_edge":
      if (case_writes(BEQ_REG_ADAPT_MASK, 32'h0, 32'h0) == 0) problem = "no ADAPT_MASK write";
    "adapt_l_low", "adapt_l_high": begin
      int level_edge = case_access_after(BEQ_REG_LEVEL, 1'b1, -1);
      int commit_edge = case_access_after(BEQ_REG_COMMIT, 1'b1, level_edge);
      int enable_edge = case_access_after(BEQ_REG_ADAPT_CTRL, 1'b1, commit_edge);
      if (level_edge < 0) problem = "no LEVEL write";
      else if (commit_edge < 0) problem = "no COMMIT after the LEVEL write";
      else if (enable_edge < 0) problem = "adaptation not enabled after the commit of the starting L";
      else if (u_case.target_log2 < 0) problem = "no target line";
    end
    "adapt_h1_limit":
      if (h1_sets_at_limit() < 2) problem = "h1 not held at a written limit with its mask bit 0";
    "adapt_gap_lane0": begin
      int first;
      int after_gap;
      lane0_restarts(first, after_gap);
      if (first == 0) problem = "the first valid word is no adaptation word";
      else if (after_gap == 0) problem = "no adaptation word at phase 0 right after invalid words";
    end
    "adapt_masked_limit": begin
      int limit_edge = case_first_limit_write();
      int commit_edge = case_access_after(BEQ_REG_COMMIT, 1'b1, limit_edge);
      logic [31:0] mask = case_register_at(BEQ_REG_ADAPT_MASK, 32'h0, commit_edge + 1);
      if (limit_edge < 0 || commit_edge < 0) problem = "no LIMIT write loaded by a commit";
      else if ((mask & adapted_bits()) == 0) problem = "no adapted coefficient masked at the commit";
      else if (case_access_after(BEQ_REG_LIMIT_FLAGS, 1'b0, commit_edge) < 0) problem = "LIMIT_FLAGS not read after the commit";
    end
    default: problem = "no such adaptation test";
  endcase
  if (problem != "") fail_now($sformatf("case %s: %s", case_name, problem));
  adapt(case_name);
  if (name == "adapt_mode_switch")
    check(switches_to_mlsd > 0 && switches_to_dfe > 0,
          $sformatf("%0d switches to MLSD and %0d to DFE, expected both", switches_to_mlsd, switches_to_dfe));
endtask

// Reset in mid-adaptation, then a second case from the state it leaves.
task automatic test_adapt_reset_mid();
  string  first = "adapt_ch04_mlsd";
  longint s0;
  int     cut;
  bit     irq_before;
  void'($value$plusargs("CASE_FIRST=%s", first));
  load_case(first);
  if (!u_case.adapt) fail_now($sformatf("case %s is not an adaptation case", first));
  cut = u_case.words() / 2;
  if (u_case.eset_word.size() < 2 || u_case.eset_word[1] >= cut)
    fail_now($sformatf("case %s changes no active set before the cut at word %0d", first, cut));
  check_coef_nets();
  prepare_case(u_case.mode[0]);
  clear_counts();
  s0 = edge_count + 3;
  fork
    run_stream(s0);
    begin
      wait_edge(s0 + cut);
      stream_abort = 1;
      while (u_apb.busy) @(negedge rx_clk);
      irq_before = irq;
      reset_assert();
      cycles(6);
      reset_release();
      cycles(1);
    end
  join
  $display("reset at case %s edge %0d, after %0d active set changes, irq %b before it", first, edge_count - s0,
           set_changes_seen, irq_before);
  check(set_changes_seen > 0, "no active set change before the reset");
  check(dfe_words > 0 && dfe_words < u_case.valid_words(),
        $sformatf("%0d DFE words before the reset; expected some but not all", dfe_words));
  expect_reset_registers();
  expect_active_set_reset();

  // the second case, without a further reset
  load_case(case_of("adapt_ch09_dfe"));
  if (!u_case.adapt) fail_now($sformatf("case %s is not an adaptation case", case_name));
  dac_code = 7'(u_case.code);
  adapt_freeze = 1'b0;
  if (u_case.mode[0] != MODE_RESET) reg_write(BEQ_REG_MODE, {31'd0, u_case.mode[0]});
  write_shadow(0);
  reg_write(BEQ_REG_COMMIT, 32'd1);
  expect_active_set(0);
  settle_mode();
  clear_counts();
  run_stream(edge_count + 3);
  report_stream(u_case.mode[0]);
  report_adaptation();
  check(pcs_words == u_case.valid_words() - drop_event_edge.size(),
        $sformatf("data port gave %0d valid words, expected %0d less %0d dropped", pcs_words, u_case.valid_words(),
                  drop_event_edge.size()));
endtask

// The coefficient nets hold the reset set.
task automatic expect_active_set_reset();
  for (int t = 0; t < TAPS; t++)
    check(u_dut.beq_coef_taps[TAP_W*t +: TAP_W] === TAP_W'(tap_reset(t)),
          $sformatf("active tap %0d is %0d after reset", t, $signed(u_dut.beq_coef_taps[TAP_W*t +: TAP_W])));
  check(u_dut.beq_coef_level === LEVEL_W'(LEVEL_RESET) && u_dut.beq_coef_h1 === H1_W'(0),
        $sformatf("active L %0d, h1 %0d after reset", u_dut.beq_coef_level, $signed(u_dut.beq_coef_h1)));
endtask

// A valid word on both outputs in every cycle of a long run of random samples.
task automatic test_throughput();
  int     words = 20000;
  bit     mlsd_mode = case_mode();
  longint start;
  void'($value$plusargs("WORDS=%d", words));
  if (!fixed_watchdog) max_cycles = edge_count + words + 2000;
  if (mlsd_mode != MODE_RESET) reg_write(BEQ_REG_MODE, {31'd0, mlsd_mode});
  settle_mode();
  clear_counts();
  monitor_data = 0;
  start = edge_count + 3;
  for (int i = 0; i < words; i++) begin
    wait_edge(start + i - 1);
    for (int l = 0; l < LANES; l++) adc_data[7*l +: 7] = 7'($urandom_range(0, 127));
    adc_valid = 1'b1;
    stream_word[start + i] = -1;
    stream_valid[start + i] = 1'b1;
  end
  @(negedge rx_clk);
  adc_valid = 1'b0;
  adc_data = '0;
  wait_edge(start + words + LAT_DATA_MLSD + 4);
  $display("throughput: %0d words in, %0d on the DFE port, %0d on the data port", words, dfe_valid_edges, pcs_valid_edges);
  check(dfe_valid_edges == words, $sformatf("DFE port gave %0d words of %0d", dfe_valid_edges, words));
  check(pcs_valid_edges == words, $sformatf("data port gave %0d words of %0d", pcs_valid_edges, words));
  check(first_dfe_valid == start + LAT_DFE, $sformatf("first DFE word at edge %0d, expected %0d", first_dfe_valid,
                                                      start + LAT_DFE));
  check(first_pcs_valid == start + (mlsd_mode ? LAT_DATA_MLSD : LAT_DATA_DFE),
        $sformatf("first data word at edge %0d, expected %0d", first_pcs_valid,
                  start + (mlsd_mode ? LAT_DATA_MLSD : LAT_DATA_DFE)));
endtask

// MODE SWITCHES

// Both directions several times in traffic, with a MODE write during a
// switch each way. Word numbers on the data port follow from the monitor.
task automatic test_mode_switch();
  longint s0;
  int     last_action;
  if (MLSD == 0) fail_now("mode switches need the MLSD build");
  load_case(case_of("ch01_gain"));
  last_action = 360;
  if (u_case.words() < last_action + 20)
    fail_now($sformatf("case has %0d words, the switch schedule needs %0d", u_case.words(), last_action + 20));
  prepare_case(1'b1);
  clear_counts();
  s0 = edge_count + 3;

  // MLSD to DFE, then back
  add_action(s0 + 30, ACTION_WRITE, BEQ_REG_MODE, 0);
  add_action(s0 + 45, ACTION_STATUS_SWITCH, 0, 0);
  add_action(s0 + 70, ACTION_DROP_CHECK, 0, 0);
  add_action(s0 + 75, ACTION_WRITE, BEQ_REG_MODE, 1);
  add_action(s0 + 95, ACTION_STATUS_SWITCH, 0, 1);

  // MODE written back during a switch to DFE, so the switch to MLSD starts
  // at e + 32, and back again during that one, so the next starts at e + 47
  add_action(s0 + 130, ACTION_WRITE, BEQ_REG_MODE, 0);
  add_action(s0 + 140, ACTION_WRITE, BEQ_REG_MODE, 1);
  add_action(s0 + 180, ACTION_WRITE, BEQ_REG_MODE, 0);
  add_action(s0 + 250, ACTION_DROP_CHECK, 0, 0);

  // DROP_COUNT cleared, one more round trip
  add_action(s0 + 256, ACTION_WRITE, BEQ_REG_DROP_COUNT, 0);
  add_action(s0 + 260, ACTION_WRITE, BEQ_REG_MODE, 1);
  add_action(s0 + 315, ACTION_WRITE, BEQ_REG_MODE, 0);
  add_action(s0 + 325, ACTION_WRITE, BEQ_REG_MODE, 1);

  // DROP_COUNT cleared at an edge that drops a word, which counts after it
  add_action(s0 + 330, ACTION_WRITE, BEQ_REG_DROP_COUNT, 0);
  add_action(s0 + last_action, ACTION_DROP_CHECK, 0, 0);

  run_stream(s0);
  report_stream(1'b1);
  $display("switches: %0d to MLSD, %0d to DFE, %0d valid words dropped", switches_to_mlsd, switches_to_dfe,
           drop_event_edge.size());
  foreach (switch_edge[k]) $display("switch to %s at edge %0d (stream word %0d)", switch_to_mlsd[k] ? "MLSD" : "DFE",
                                    switch_edge[k], switch_edge[k] - s0);
  check(switches_to_mlsd == 4 && switches_to_dfe == 4,
        $sformatf("%0d switches to MLSD and %0d to DFE, expected 4 each", switches_to_mlsd, switches_to_dfe));
  check(pcs_words == u_case.valid_words() - drop_event_edge.size(),
        $sformatf("data port gave %0d valid words, expected %0d less %0d dropped", pcs_words, u_case.valid_words(),
                  drop_event_edge.size()));
  settle_mode();
  check_drop_count();
endtask

// Switches while the sample valid is low: to MLSD with the MODE write inside
// the first gap, and to DFE with the dropped words spanning it.
task automatic test_mode_switch_gap();
  int     first;
  int     last;
  longint s0;
  longint e;
  if (MLSD == 0) fail_now("mode switches need the MLSD build");
  load_case(case_of("gap"));
  find_gap(first, last);
  if (first < 0) fail_now("gap case has no invalid run between valid words");
  $display("gap at stream words %0d to %0d", first, last);
  if (first < 10) fail_now("gap too close to the start of the case for the switches");

  // to MLSD, the write completing at the first invalid word's sampling edge
  prepare_case(1'b0);
  clear_counts();
  s0 = edge_count + 3;
  add_action(s0 + first, ACTION_WRITE, BEQ_REG_MODE, 1);
  run_stream(s0);
  report_stream(1'b0);
  check(switches_to_mlsd == 1, $sformatf("%0d switches to MLSD, expected 1", switches_to_mlsd));
  check(pcs_words == u_case.valid_words(), $sformatf("data port gave %0d valid words of %0d", pcs_words,
                                                     u_case.valid_words()));

  // to DFE, the 32 dropped words starting 5 words before the gap
  prepare_case(1'b1);
  clear_counts();
  s0 = edge_count + 3;
  e = s0 + first - 5 + LAT_DATA_MLSD;
  add_action(e - 1, ACTION_WRITE, BEQ_REG_MODE, 0);
  add_action(e + 40, ACTION_DROP_CHECK, 0, 0);
  run_stream(s0);
  report_stream(1'b1);
  check(switches_to_dfe == 1, $sformatf("%0d switches to DFE, expected 1", switches_to_dfe));
  check(drop_event_edge.size() < DROPPED_WORDS && drop_event_edge.size() > 0,
        $sformatf("%0d valid words dropped; the gap should leave between 1 and 31", drop_event_edge.size()));
  check(pcs_words == u_case.valid_words() - drop_event_edge.size(),
        $sformatf("data port gave %0d valid words, expected %0d less %0d dropped", pcs_words, u_case.valid_words(),
                  drop_event_edge.size()));
endtask

// From DFE mode: MODE 1 at edge a - 1, so a switch to the MLSD at a, and 0
// at a + 23, queued for a switch back at a + 47. MODE 1 again at a + k, then
// 0 at a + 90. From k = 47 on the switch back starts and the 1 is queued
// behind it (MLSD at a + 79, DFE at a + 126). Up to k = 46 the 1 cancels the
// queued switch and the 0 at a + 90 starts one at a + 91. STATUS is read
// every second edge, on even edges in one run and on odd ones in the next.
task automatic test_mode_switch_queued();
  int queued_write[] = '{45, 46, 47, 48, 49};
  if (MLSD == 0) fail_now("mode switches need the MLSD build");
  load_case(case_of("ch01_gain"));
  if (u_case.words() < 200) fail_now($sformatf("case has %0d words, the switches need 200", u_case.words()));
  foreach (queued_write[i]) for (int phase = 0; phase < 2; phase++) mode_queued_round(queued_write[i], phase);
endtask

task automatic mode_queued_round(input int k, input int phase);
  longint s0;
  longint a;
  longint expected_edge[$];
  bit     expected_mlsd[$];
  bit     taken[longint];  // edges at which no further access can complete

  $display("MODE 1 again at a + %0d, STATUS read from a - %0d", k, 8 - phase);
  prepare_case(1'b0);
  clear_counts();
  s0 = edge_count + 3;
  a = s0 + 20;
  add_action(a - 1, ACTION_WRITE, BEQ_REG_MODE, 1);
  add_action(a + 23, ACTION_WRITE, BEQ_REG_MODE, 0);
  add_action(a + k, ACTION_WRITE, BEQ_REG_MODE, 1);
  add_action(a + 90, ACTION_WRITE, BEQ_REG_MODE, 0);
  foreach (action_edge[i]) for (int d = -1; d <= 1; d++) taken[action_edge[i] + d] = 1;

  // STATUS at every second edge that the writes leave free
  for (longint r = a - 8 + phase; r <= a + 180; r++)
    if (!taken.exists(r)) begin
      add_action(r, ACTION_STATUS, 0, 0);
      taken[r + 1] = 1;
    end

  run_stream(s0);
  report_stream(1'b0);
  if (k >= 47) begin
    expected_edge = '{a, a + 47, a + 79, a + 126};
    expected_mlsd = '{1, 0, 1, 0};
  end else begin
    expected_edge = '{a, a + 91};
    expected_mlsd = '{1, 0};
  end
  foreach (switch_edge[j]) $display("switch to %s at a + %0d", switch_to_mlsd[j] ? "MLSD" : "DFE", switch_edge[j] - a);
  check(switch_edge.size() == expected_edge.size() + 1,
        $sformatf("%0d switches, expected %0d after the one of the preparation", switch_edge.size(), expected_edge.size() + 1));
  foreach (expected_edge[j])
    if (j + 1 < switch_edge.size())
      check(switch_edge[j+1] == expected_edge[j] && switch_to_mlsd[j+1] == expected_mlsd[j],
            $sformatf("switch to %s at a + %0d, expected one to %s at a + %0d", switch_to_mlsd[j+1] ? "MLSD" : "DFE",
                      switch_edge[j+1] - a, expected_mlsd[j] ? "MLSD" : "DFE", expected_edge[j] - a));
  check(pcs_words == u_case.valid_words() - drop_event_edge.size(),
        $sformatf("data port gave %0d valid words, expected %0d less %0d dropped", pcs_words, u_case.valid_words(),
                  drop_event_edge.size()));
  settle_mode();
  check_drop_count();
endtask

// Random MODE writes and STATUS reads in traffic, from either mode. About
// every second access is aimed at the first edge at which a new switch can
// start or an edge either side of it, where a write meets a queued switch.
// An aimed write inverts the register.
task automatic test_mode_switch_random();
  int rounds = 16;
  void'($value$plusargs("ROUNDS=%d", rounds));
  if (MLSD == 0) fail_now("mode switches need the MLSD build");
  load_case(case_of("ch01_gain"));
  if (u_case.words() < 200) fail_now($sformatf("case has %0d words, the switches need 200", u_case.words()));
  for (int round = 0; round < rounds; round++) mode_random_round(round);
endtask

task automatic mode_random_round(input int round);
  bit     start_mode = 1'($urandom_range(0, 1));
  int     writes;
  int     reads;
  int     aimed;
  longint s0;

  prepare_case(start_mode);
  clear_counts();
  s0 = edge_count + 3;
  fork
    run_stream(s0);
    mode_random_accesses(s0 + 4, s0 + u_case.words() - 60, start_mode, writes, reads, aimed);
  join

  report_stream(start_mode);
  $display("round %0d from %s mode: %0d MODE writes (%0d aimed), %0d STATUS reads, %0d switches to MLSD, %0d to DFE, %0d dropped",
           round, start_mode ? "MLSD" : "DFE", writes, aimed, reads, switches_to_mlsd, switches_to_dfe,
           drop_event_edge.size());
  check(pcs_words == u_case.valid_words() - drop_event_edge.size(),
        $sformatf("data port gave %0d valid words, expected %0d less %0d dropped", pcs_words, u_case.valid_words(),
                  drop_event_edge.size()));
  settle_mode();
  check_drop_count();
endtask

task automatic mode_random_accesses(input longint first, input longint last, input bit register, output int writes,
                                    output int reads, output int aimed);
  writes = 0;
  reads = 0;
  aimed = 0;
  forever begin
    longint earliest = edge_count + 2 > first ? edge_count + 2 : first;
    longint at = earliest + $urandom_range(0, 40);
    bit     aim = 1'b0;
    if ($urandom_range(0, 1) == 0 && switch_busy_until + 2 >= earliest) begin
      at = switch_busy_until + $urandom_range(0, 2);
      if (at < earliest) at = earliest;
      aim = 1'b1;
    end
    if (at > last) break;

    if ($urandom_range(0, aim ? 3 : 2) == 0) begin
      wait_edge(at - 2);
      check_status();
      reads++;
    end else begin
      register = aim ? !register : 1'($urandom_range(0, 1));
      reg_write_at(at, BEQ_REG_MODE, {31'd0, register});
      writes++;
      if (aim) aimed++;
    end
  end
endtask

// A build without the MLSD refuses MODE = 1, before and during traffic.
task automatic test_mode_refused();
  logic [31:0] data;
  bit          error;
  if (MLSD != 0) fail_now("the refusal of MODE = 1 applies to the build without the MLSD");
  reg_write_raw(BEQ_REG_MODE, 32'h1, error);
  check(error, "MODE = 1 accepted without the MLSD");
  u_apb.expect_read(BEQ_REG_MODE, 32'h0);
  u_apb.expect_read(BEQ_REG_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_BUILD, 32'h0, 32'h1000);

  load_case(case_of("ch01_agree"));
  prepare_case(1'b0);
  clear_counts();
  add_action(edge_count + 3 + u_case.words() / 2, ACTION_WRITE_REFUSED, BEQ_REG_MODE, 1);
  run_stream(edge_count + 3);
  report_stream(1'b0);
  check(pcs_words == u_case.valid_words(), $sformatf("data port gave %0d valid words of %0d", pcs_words,
                                                     u_case.valid_words()));
  u_apb.expect_read(BEQ_REG_MODE, 32'h0);
  u_apb.expect_read(BEQ_REG_STATUS, 32'h0);
endtask

// THRESHOLD ENABLE

// THR_EN cleared and set again in traffic. The error bits are zero from the
// second edge after the clearing write and follow the case again from the
// second edge after the setting one.
task automatic test_thr_en();
  longint s0;
  int     n;
  int     forced_ones = 0;
  load_case(case_of("ch01_agree"));
  n = u_case.words();
  prepare_case(case_mode());
  clear_counts();
  s0 = edge_count + 3;
  add_action(s0 + n / 3, ACTION_WRITE, BEQ_REG_CTRL, 0);
  add_action(s0 + 2 * n / 3, ACTION_WRITE, BEQ_REG_CTRL, 1);
  run_stream(s0);
  report_stream(case_mode());
  for (int w = 0; w < n; w++) begin
    longint port_edge = s0 + w + LAT_DFE;
    if (u_case.valid[w] && !thr_enabled(port_edge) && u_case.dfe_err[w] != '0) forced_ones++;
  end
  $display("error bits forced to zero in %0d words, %0d of which had ones in the case", err_forced_words, forced_ones);
  check(forced_ones > 0, "no word with error bits fell in the disabled window");
  u_apb.expect_read(BEQ_REG_CTRL, 32'h1);
endtask

// REGISTERS

task automatic test_reg_reset();
  expect_reset_registers();
endtask

task automatic test_reg_errors();
  logic [11:0] unmapped[11] = '{12'h018, 12'h01C, 12'h06C, 12'h090, 12'h0BC, 12'h0F4, 12'h0FC, 12'h100, 12'h400,
                              12'h800, 12'hFFC};
  logic [11:0] read_only[7] = '{BEQ_REG_ID, BEQ_REG_BUILD, BEQ_REG_STATUS, BEQ_REG_ADAPT_STATUS, BEQ_REG_MSE,
                               BEQ_REG_DISAGREE, BEQ_REG_MON_STATUS};
  logic [31:0] data;

  // read-only registers
  foreach (read_only[i]) u_apb.write_expect_error(read_only[i], 32'hFFFF_FFFF);

  // unmapped offsets
  foreach (unmapped[i]) begin
    u_apb.read_expect_error(unmapped[i]);
    u_apb.write_expect_error(unmapped[i], 32'hFFFF_FFFF);
  end
  expect_reset_registers();

  // taps the build does not have
  for (int t = TAPS; t < BEQ_MAX_TAPS; t++) reg_write(tap_address(t), 32'h0000_0011);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  for (int t = TAPS; t < BEQ_MAX_TAPS; t++) u_apb.expect_read(tap_address(t), 32'h0);

  // unlisted bits
  reg_write(BEQ_REG_CTRL, 32'hFFFF_FFFE);
  u_apb.expect_read(BEQ_REG_CTRL, 32'h0);
  reg_write(BEQ_REG_CTRL, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_CTRL, 32'h1);
  reg_write(BEQ_REG_LEVEL, 32'hFFFF_FD9C);
  reg_write(BEQ_REG_H1, 32'h0000_0180);
  reg_write(tap_address(0), 32'h0000_0BC0);
  reg_write(tap_address(1), 32'hFFFF_F9C0);
  reg_write(BEQ_REG_COMMIT, 32'hFFFF_FFFD);
  u_apb.expect_read(BEQ_REG_LEVEL, 32'h0000_019C);
  u_apb.expect_read(BEQ_REG_H1, 32'hFFFF_FF80);
  u_apb.expect_read(tap_address(0), 32'hFFFF_FFC0);
  u_apb.expect_read(tap_address(1), 32'h0000_01C0);
  u_apb.expect_read(BEQ_REG_COMMIT, 32'h0);

  // coefficient reset, with the commit bit and written shadows beside it
  reg_write(BEQ_REG_LEVEL, 32'd777);
  reg_write(BEQ_REG_COMMIT, 32'hFFFF_FFFF);
  for (int t = 0; t < BEQ_MAX_TAPS; t++) u_apb.expect_read(tap_address(t), (t < TAPS) ? tap_word(tap_reset(t)) : 32'd0);
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(LEVEL_RESET));
  u_apb.expect_read(BEQ_REG_H1, 32'd0);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(LEVEL_RESET));

  // adaptation, monitor and interrupt registers, every bit written
  reg_write(BEQ_REG_ADAPT_CTRL, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_CTRL, 32'h0000_0071);
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h0);
  reg_write(BEQ_REG_ADAPT_GEAR, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_GEAR, 32'hFFFF_00FF);
  reg_write(BEQ_REG_ADAPT_MASK, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_MASK, adapted_bits());
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  reg_write(BEQ_REG_SETTLE_CTRL, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_SETTLE_CTRL, 32'h0000_FFFF);
  reg_write(BEQ_REG_MON_CTRL, 32'hFFFF_FFFE);
  u_apb.expect_read(BEQ_REG_MON_CTRL, 32'h0000_FF00);
  reg_write(BEQ_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h0);
  reg_write(BEQ_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_IRQ_ENABLE, 32'h0000_0007);
  reg_write(BEQ_REG_MSE_THR, 32'h1234_5678);
  u_apb.expect_read(BEQ_REG_MSE_THR, 32'h1234_5678);
  // LIMIT words are shadows: written values read back only after a commit,
  // and a commit of the reset limits over them clamps nothing
  for (int c = 0; c < BEQ_COEFS; c++) begin
    reg_write(BEQ_REG_LIMIT0 + 12'(4 * c), 32'hFFFF_FFFF);
    u_apb.expect_read(BEQ_REG_LIMIT0 + 12'(4 * c), limit_reset(c));
  end
  for (int c = 0; c < BEQ_COEFS; c++) reg_write(BEQ_REG_LIMIT0 + 12'(4 * c), limit_reset(c) | ~limit_fields(c));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  for (int c = 0; c < BEQ_COEFS; c++) u_apb.expect_read(BEQ_REG_LIMIT0 + 12'(4 * c), limit_reset(c));
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  check(irq === 1'b0, $sformatf("irq %b with every enable set and no status bit", irq));

  // DROP_COUNT write
  reg_write(BEQ_REG_DROP_COUNT, 32'h1234_5678);
  u_apb.expect_read(BEQ_REG_DROP_COUNT, 32'h0);

  // MODE, unlisted bits
  if (MLSD != 0) begin
    reg_write(BEQ_REG_MODE, 32'hFFFF_FFFE);
    u_apb.expect_read(BEQ_REG_MODE, 32'h0);
    settle_mode();
    reg_write(BEQ_REG_MODE, 32'hFFFF_FFFF);
    u_apb.expect_read(BEQ_REG_MODE, 32'h1);
    settle_mode();
    check_drop_count();
  end
endtask

// Shadow writes load only at COMMIT, only the written coefficients load,
// and reads return active values.
task automatic test_commit();
  int main = BEQ_FFE_PRE;
  int other = TAPS - 1;
  int expected[BEQ_MAX_TAPS];
  for (int t = 0; t < BEQ_MAX_TAPS; t++) expected[t] = tap_reset(t);

  reg_write(tap_address(3), 32'h0000_0005);
  u_apb.expect_read(tap_address(3), 32'h0);
  reg_write(BEQ_REG_COMMIT, 32'h0);
  u_apb.expect_read(tap_address(3), 32'h0);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  expected[3] = 5;
  u_apb.expect_read(tap_address(3), 32'h5);

  // a tap written twice, the level, and nothing else
  reg_write(tap_address(other), tap_word(-300));
  reg_write(tap_address(other), tap_word(301));
  reg_write(BEQ_REG_LEVEL, 32'd640);
  u_apb.expect_read(tap_address(other), tap_word(expected[other]));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(LEVEL_RESET));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  expected[other] = 301;
  for (int t = 0; t < TAPS; t++) u_apb.expect_read(tap_address(t), tap_word(expected[t]));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'd640);
  u_apb.expect_read(BEQ_REG_H1, 32'd0);

  // a commit with nothing written
  reg_write(BEQ_REG_COMMIT, 32'h1);
  for (int t = 0; t < TAPS; t++) u_apb.expect_read(tap_address(t), tap_word(expected[t]));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'd640);

  // h1 and the main tap, negative values
  reg_write(BEQ_REG_H1, h1_word(-3));
  reg_write(tap_address(main), tap_word(-512));
  u_apb.expect_read(BEQ_REG_H1, 32'd0);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  expected[main] = -512;
  u_apb.expect_read(BEQ_REG_H1, 32'hFFFF_FFFD);
  for (int t = 0; t < TAPS; t++) u_apb.expect_read(tap_address(t), tap_word(expected[t]));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'd640);

  // every coefficient at once, at the ends of the formats
  for (int t = 0; t < TAPS; t++) begin
    expected[t] = 511 - 102 * t;
    reg_write(tap_address(t), tap_word(expected[t]));
  end
  reg_write(BEQ_REG_LEVEL, 32'd1023);
  reg_write(BEQ_REG_H1, h1_word(127));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  for (int t = 0; t < TAPS; t++) u_apb.expect_read(tap_address(t), tap_word(expected[t]));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'd1023);
  u_apb.expect_read(BEQ_REG_H1, 32'd127);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);

  // reset brings back the reset set
  reset_block(3);
  expect_reset_registers();
endtask

// RESETS

// The receive reset in mid-traffic, then the same case from the state it
// leaves, without a further reset.
task automatic test_reset_traffic();
  bit     mlsd_mode = case_mode();
  longint s0;
  int     cut;
  load_case(case_of("ch01_agree"));
  prepare_case(mlsd_mode);
  clear_counts();
  s0 = edge_count + 3;
  cut = u_case.words() / 2;
  fork
    run_stream(s0);
    begin
      wait_edge(s0 + cut);
      while (u_apb.busy) @(negedge rx_clk);
      stream_abort = 1;
      reset_assert();
      cycles(6);
      reset_release();
      cycles(1);
    end
  join
  check(dfe_words > 0 && dfe_words < u_case.valid_words(),
        $sformatf("%0d DFE words before the reset; expected some but not all", dfe_words));
  expect_reset_registers();

  // the case again
  dac_code = 7'(u_case.code);
  if (mlsd_mode != MODE_RESET) reg_write(BEQ_REG_MODE, {31'd0, mlsd_mode});
  write_shadow(0);
  reg_write(BEQ_REG_COMMIT, 32'd1);
  expect_active_set(0);
  settle_mode();
  clear_counts();
  run_stream(edge_count + 3);
  report_stream(mlsd_mode);
  check(pcs_words == u_case.valid_words(), $sformatf("data port gave %0d valid words of %0d", pcs_words,
                                                     u_case.valid_words()));
endtask

// APB accesses whose access phase is the first cycle after the block leaves
// reset: a read, then a write that takes effect.
task automatic test_reset_access();
  logic [31:0] data;
  bit          error;
  longint      first;

  reset_assert();
  cycles(5);
  reset_release();
  first = edge_count + 2;
  u_apb.transfer(1'b0, BEQ_REG_ID, 32'h0, data, error);
  check(u_apb.done_edge == first && data == ID_VALUE && !error,
        $sformatf("first read after reset: edge %0d (expected %0d), data 0x%08h, PSLVERR %0d", u_apb.done_edge, first,
                  data, error));

  reset_assert();
  cycles(3);
  reset_release();
  first = edge_count + 2;
  u_apb.transfer(1'b1, BEQ_REG_CTRL, 32'h0, data, error);
  note_write(BEQ_REG_CTRL, 32'h0, error, u_apb.done_edge);
  check(u_apb.done_edge == first && !error,
        $sformatf("first write after reset: edge %0d (expected %0d), PSLVERR %0d", u_apb.done_edge, first, error));
  u_apb.expect_read(BEQ_REG_CTRL, 32'h0);

  // a read in its access phase when the reset asserts completes only after
  // the block has left reset
  fork
    u_apb.transfer(1'b0, BEQ_REG_ID, 32'h0, data, error);
    begin
      @(negedge rx_clk);
      reset_assert();
      cycles(3);
      reset_release();
      first = edge_count + 2;
    end
  join
  check(u_apb.done_edge == first && data == ID_VALUE && !error,
        $sformatf("read held over a reset: completed at edge %0d (expected %0d), data 0x%08h, PSLVERR %0d",
                  u_apb.done_edge, first, data, error));

  // a reset with an access following straight after the release edge
  reset_assert();
  reset_release();
  first = edge_count + 2;
  u_apb.transfer(1'b0, BEQ_REG_CTRL, 32'h0, data, error);
  check(u_apb.done_edge == first && data == 32'h1 && !error,
        $sformatf("read of CTRL after a one-cycle reset: edge %0d (expected %0d), data 0x%08h, PSLVERR %0d",
                  u_apb.done_edge, first, data, error));
  expect_reset_registers();
endtask

// The first word sampled at the first edge after the block leaves reset,
// with a case whose first set is the reset set.
task automatic test_reset_first_word();
  bit mlsd_mode = MODE_RESET;
  load_case(case_of("hand_reset_set"));
  if (!case_starts_from_reset_set()) fail_now("case does not start with the reset set");
  dac_code = 7'(u_case.code);
  reset_assert();
  cycles(4);
  action_edge.delete();
  action_kind.delete();
  action_argument.delete();
  action_value.delete();
  clear_counts();
  reset_release();
  run_stream(edge_count + 2);
  report_stream(mlsd_mode);
  check(first_valid_sample == reset_first_edge + 2 || !u_case.valid[0],
        $sformatf("first word sampled at edge %0d, release edge %0d", first_valid_sample, reset_first_edge));
endtask

`include "beq_tests_ctrl.svh"

// DISPATCH

task automatic run_test(input string name);
  bit ctrl_ran;
  if (starts_with(name, "adapt_dfe_")) test_adapt(case_of({"adapt_", after(name, "adapt_dfe_"), "_dfe"}), 0);
  else if (starts_with(name, "adapt_ch")) test_adapt(case_of({name, "_mlsd"}), 1);
  else if (name == "adapt_l16" || name == "adapt_p2" || name == "adapt_p8") test_adapt(case_of(name), -1);
  else if (name == "adapt_reset_mid") test_adapt_reset_mid();
  else if (starts_with(name, "adapt_")) test_adapt_named(name);
  else if (starts_with(name, "conv_")) test_conv(case_of(name));
  else if (starts_with(name, "gain_adapt_")) test_gain_adapt(case_of(name));
  else if (starts_with(name, "rx_isi_")) test_agree(case_of(name), case_mode());
  else if (starts_with(name, "agree_dfe_")) test_agree(case_of({after(name, "agree_dfe_"), "_agree"}), 1'b0);
  else if (starts_with(name, "agree_")) test_agree(case_of({after(name, "agree_"), "_agree"}), case_mode());
  else if (starts_with(name, "h05_")) test_agree(case_of({after(name, "h05_"), "_h05"}), case_mode());
  else if (starts_with(name, "gain_h05_")) test_gain(case_of({after(name, "gain_h05_"), "_gain_stress_h05"}));
  else if (starts_with(name, "gain_")) test_gain(case_of({after(name, "gain_"), "_gain_stress"}));
  else if (starts_with(name, "hand_")) test_agree(case_of(name), case_mode());
  else begin
    case (name)
      "gap":              test_gap();
      "set_change":       test_set_change();
      "saturation":       test_agree(case_of("random"), case_mode());
      "throughput":       test_throughput();
      "mode_switch":      test_mode_switch();
      "mode_switch_gap":  test_mode_switch_gap();
      "mode_switch_queued": test_mode_switch_queued();
      "mode_switch_random": test_mode_switch_random();
      "mode_refused":     test_mode_refused();
      "thr_en":           test_thr_en();
      "reg_reset":        test_reg_reset();
      "reg_errors":       test_reg_errors();
      "commit":           test_commit();
      "reset_traffic":    test_reset_traffic();
      "reset_access":     test_reset_access();
      "reset_first_word": test_reset_first_word();
      default: begin
        run_ctrl_test(name, ctrl_ran);
        if (!ctrl_ran) fail_now($sformatf("unknown test %s", name));
      end
    endcase
  end
endtask
