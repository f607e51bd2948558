// TRAFFIC
// Random PAM4 words with one post-cursor and a little noise, the same on
// every run. Nothing is compared with a case, so the port monitors check
// only the valids and unknown values.

int unsigned ctrl_random = 32'h2545_F491;
int          ctrl_previous = -3;
bit          ctrl_traffic = 0;
bit          ctrl_traffic_busy = 0;
bit          ctrl_valid = 1;
logic [7*LANES-1:0] ctrl_words[longint];  // presented words by sampling edge

function automatic int unsigned ctrl_next();
  ctrl_random ^= ctrl_random << 13;
  ctrl_random ^= ctrl_random >> 17;
  ctrl_random ^= ctrl_random << 5;
  return ctrl_random;
endfunction

function automatic logic [7*LANES-1:0] ctrl_word();
  logic [7*LANES-1:0] word;
  for (int l = 0; l < LANES; l++) begin
    int unsigned r = ctrl_next();
    int          a = 2 * int'(r % 4) - 3;
    int          x = 14 * a + 5 * ctrl_previous + int'((r >> 2) % 8) - 3;
    word[7*l+:7] = 7'(x);
    ctrl_previous = a;
  end
  return word;
endfunction

// Presents the word sampled at the next edge.
function automatic void ctrl_present(bit valid);
  longint n = edge_count + 1;
  adc_data = valid ? ctrl_word() : '0;
  adc_valid = valid;
  ctrl_words[n] = adc_data;
  stream_word[n] = -1;
  stream_valid[n] = valid;
endfunction

task automatic ctrl_drive();
  ctrl_traffic_busy = 1;
  if (rx_clk !== 1'b0) @(negedge rx_clk);
  while (ctrl_traffic) begin
    ctrl_present(ctrl_valid);
    @(negedge rx_clk);
  end
  adc_data = '0;
  adc_valid = 1'b0;
  ctrl_traffic_busy = 0;
endtask

task automatic ctrl_traffic_start();
  monitor_data = 0;
  ctrl_traffic = 1;
  fork
    ctrl_drive();
  join_none
  cycles(1);
endtask

task automatic ctrl_traffic_stop();
  ctrl_traffic = 0;
  while (ctrl_traffic_busy) @(negedge rx_clk);
endtask

// One valid word alone, sampled at edge n.
task automatic ctrl_single_word(output longint n);
  if (rx_clk !== 1'b0) @(negedge rx_clk);
  n = edge_count + 1;
  ctrl_present(1'b1);
  @(negedge rx_clk);
  adc_data = '0;
  adc_valid = 1'b0;
endtask

// One valid word of equal samples alone, sampled at edge n.
task automatic ctrl_flat_word(input int sample, output longint n);
  if (rx_clk !== 1'b0) @(negedge rx_clk);
  n = edge_count + 1;
  for (int l = 0; l < LANES; l++) adc_data[7*l+:7] = 7'(sample);
  adc_valid = 1'b1;
  ctrl_words[n] = adc_data;
  stream_word[n] = -1;
  stream_valid[n] = 1'b1;
  @(negedge rx_clk);
  adc_data = '0;
  adc_valid = 1'b0;
endtask

// ENABLE RECORD
// The value of each gate enable before edge m, which decides the loads at m.

localparam int GATE_MLSD = 0;
localparam int GATE_ADAPT = 1;
localparam int GATE_MON = 2;
localparam int GATE_THR = 3;

logic [3:0] ctrl_gates    [longint];
bit         ctrl_err_zero [longint];  // error bits registered at edge m all 0
bit         ctrl_dfe_valid[longint];
bit         ctrl_recording = 0;

task automatic ctrl_record();
  forever begin
    @(posedge rx_clk);
    ctrl_gates[edge_count+1] = {u_dut.beq_gate_thr, u_dut.beq_gate_mon, u_dut.beq_gate_adapt, u_dut.beq_gate_mlsd};
    ctrl_err_zero[edge_count] = dfe_err == '0;
    ctrl_dfe_valid[edge_count] = dfe_valid === 1'b1;
  end
endtask

task automatic ctrl_record_start();
  if (!ctrl_recording) begin
    ctrl_recording = 1;
    fork
      ctrl_record();
    join_none
  end
endtask

// Edges in first..last at which the enable was high or unknown, and the
// number of edges looked at.
function automatic longint ctrl_gate_high(int gate, longint first, longint last, output longint edges);
  longint high = 0;
  edges = 0;
  for (longint m = first; m <= last; m++) begin
    if (!ctrl_gates.exists(m)) continue;
    edges++;
    if (ctrl_gates[m][gate] !== 1'b0) high++;
  end
  return high;
endfunction

function automatic string ctrl_percent(longint high, longint edges);
  return $sformatf("%0d of %0d cycles (%0.3f%%)", high, edges, edges == 0 ? 0.0 : 100.0 * high / edges);
endfunction

// REGISTER MAP

function automatic bit ctrl_mapped(logic [11:0] address);
  logic [11:0] listed[] = '{BEQ_REG_ID, BEQ_REG_BUILD, BEQ_REG_CTRL, BEQ_REG_MODE, BEQ_REG_STATUS, BEQ_REG_DROP_COUNT,
                           BEQ_REG_COMMIT, BEQ_REG_ADAPT_CTRL, BEQ_REG_ADAPT_GEAR, BEQ_REG_ADAPT_MASK,
                           BEQ_REG_ADAPT_STATUS, BEQ_REG_LIMIT_FLAGS, BEQ_REG_SETTLE_CTRL, BEQ_REG_MON_CTRL,
                           BEQ_REG_LEVEL, BEQ_REG_H1, BEQ_REG_IRQ_STATUS, BEQ_REG_IRQ_ENABLE, BEQ_REG_MSE,
                           BEQ_REG_DISAGREE, BEQ_REG_MSE_THR, BEQ_REG_MON_STATUS};
  foreach (listed[i]) if (address == listed[i]) return 1;
  if (address >= 12'h040 && address <= 12'h068) return 1;
  return address >= 12'h0C0 && address <= 12'h0F0;
endfunction

// Coefficient indices that the build adapts: taps other than the main one,
// then L and h1.
function automatic bit ctrl_adapted(int c);
  return c != BEQ_FFE_PRE && (c < TAPS || c == BEQ_COEF_L || c == BEQ_COEF_H1);
endfunction

function automatic logic [31:0] ctrl_adapted_bits();
  logic [31:0] bits = '0;
  for (int c = 0; c < BEQ_COEFS; c++) bits[c] = ctrl_adapted(c);
  return bits;
endfunction

function automatic logic [11:0] ctrl_limit_address(int c);
  return BEQ_REG_LIMIT0 + 12'(4 * c);
endfunction

function automatic logic [31:0] ctrl_limit_reset(int c);
  return ctrl_adapted(c) ? limit_reset(c) : 32'h0;
endfunction

function automatic logic [31:0] ctrl_limits(int c, int lower, int upper);
  logic [31:0] field = limit_fields(c) & 32'hFFFF;
  return ((32'(upper) & field) << BEQ_LIMIT_UPPER_LSB) | ((32'(lower) & field) << BEQ_LIMIT_LOWER_LSB);
endfunction

task automatic ctrl_expect_adapt_reset();
  u_apb.expect_read(BEQ_REG_ADAPT_CTRL, 32'h0);
  u_apb.expect_read(BEQ_REG_ADAPT_GEAR, GEAR_RESET);
  u_apb.expect_read(BEQ_REG_ADAPT_MASK, 32'h0);
  u_apb.expect_read(BEQ_REG_ADAPT_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  u_apb.expect_read(BEQ_REG_SETTLE_CTRL, 32'd64);
  u_apb.expect_read(BEQ_REG_MON_CTRL, 32'h0000_AA00);
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_IRQ_ENABLE, 32'h0);
  u_apb.expect_read(BEQ_REG_MSE, 32'h0);
  u_apb.expect_read(BEQ_REG_DISAGREE, 32'h0);
  u_apb.expect_read(BEQ_REG_MSE_THR, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_MON_STATUS, 32'h0);
  for (int c = 0; c < BEQ_COEFS; c++) u_apb.expect_read(ctrl_limit_address(c), ctrl_limit_reset(c));
  u_apb.expect_read(BEQ_REG_COMMIT, 32'h0);
endtask

// Active set read back: the taps of the build, then L and h1.
task automatic ctrl_expect_set(input int taps[BEQ_MAX_TAPS], input int level, input int h1);
  for (int t = 0; t < BEQ_MAX_TAPS; t++) u_apb.expect_read(tap_address(t), t < TAPS ? tap_word(taps[t]) : 32'h0);
  u_apb.expect_read(BEQ_REG_LEVEL, level_word(level));
  u_apb.expect_read(BEQ_REG_H1, h1_word(h1));
endtask

// The reset set, h1 aside.
task automatic ctrl_expect_reset_set(input int h1 = 0);
  int taps[BEQ_MAX_TAPS];
  foreach (taps[t]) taps[t] = tap_reset(t);
  ctrl_expect_set(taps, LEVEL_RESET, h1);
endtask

task automatic ctrl_write_set(input int taps[BEQ_MAX_TAPS], input int level, input int h1);
  for (int t = 0; t < TAPS; t++) reg_write(tap_address(t), tap_word(taps[t]));
  reg_write(BEQ_REG_LEVEL, level_word(level));
  reg_write(BEQ_REG_H1, h1_word(h1));
endtask

// REGISTER TESTS

task automatic ctrl_test_reg_adapt_reset();
  logic [11:0] read_only[] = '{BEQ_REG_ID, BEQ_REG_BUILD, BEQ_REG_STATUS, BEQ_REG_ADAPT_STATUS, BEQ_REG_MSE,
                              BEQ_REG_DISAGREE, BEQ_REG_MON_STATUS};
  logic [11:0] above[] = '{12'h100, 12'h104, 12'h1FC, 12'h200, 12'h400, 12'h800, 12'hFFC};
  logic [31:0] adapted_bits = ctrl_adapted_bits();
  int          unmapped = 0;
  int          taps[BEQ_MAX_TAPS];
  int          other[BEQ_MAX_TAPS];

  ctrl_expect_adapt_reset();

  // read-only registers keep their values
  foreach (read_only[i]) u_apb.write_expect_error(read_only[i], 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_MSE, 32'h0);
  u_apb.expect_read(BEQ_REG_DISAGREE, 32'h0);
  u_apb.expect_read(BEQ_REG_MON_STATUS, 32'h0);

  // unmapped offsets
  for (int a = 0; a < 12'h100; a += 4)
    if (!ctrl_mapped(12'(a))) begin
      u_apb.read_expect_error(12'(a));
      u_apb.write_expect_error(12'(a), 32'hFFFF_FFFF);
      unmapped++;
    end
  foreach (above[i]) begin
    u_apb.read_expect_error(above[i]);
    u_apb.write_expect_error(above[i], 32'hFFFF_FFFF);
  end
  check(unmapped == 18, $sformatf("%0d unmapped offsets below 0x100, the register table leaves 18", unmapped));

  // W1C registers with nothing set
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  reg_write(BEQ_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  ctrl_expect_adapt_reset();

  // writable fields
  reg_write(BEQ_REG_ADAPT_CTRL, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_CTRL, 32'h0000_0071);
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h0000_0050);
  u_apb.expect_read(BEQ_REG_ADAPT_CTRL, 32'h0000_0050);
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h0);
  reg_write(BEQ_REG_ADAPT_GEAR, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_GEAR, 32'hFFFF_00FF);
  reg_write(BEQ_REG_ADAPT_GEAR, 32'h0123_4567);
  u_apb.expect_read(BEQ_REG_ADAPT_GEAR, 32'h0123_0067);
  reg_write(BEQ_REG_ADAPT_GEAR, GEAR_RESET);
  reg_write(BEQ_REG_ADAPT_MASK, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_ADAPT_MASK, adapted_bits);
  reg_write(BEQ_REG_ADAPT_MASK, 32'h0);
  reg_write(BEQ_REG_SETTLE_CTRL, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_SETTLE_CTRL, 32'h0000_FFFF);
  reg_write(BEQ_REG_SETTLE_CTRL, 32'd64);
  reg_write(BEQ_REG_MON_CTRL, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_MON_CTRL, 32'h0000_FF01);
  reg_write(BEQ_REG_MON_CTRL, 32'h0000_AA00);
  reg_write(BEQ_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  u_apb.expect_read(BEQ_REG_IRQ_ENABLE, 32'h7);
  reg_write(BEQ_REG_IRQ_ENABLE, 32'h0);
  reg_write(BEQ_REG_MSE_THR, 32'h1234_5678);
  u_apb.expect_read(BEQ_REG_MSE_THR, 32'h1234_5678);
  reg_write(BEQ_REG_MSE_THR, 32'hFFFF_FFFF);

  // limit words, one pattern each so that aliases show, with every bit
  // outside the fields set. They read back only after the commit, which
  // clamps every adapted coefficient into its new limits.
  for (int c = 0; c < BEQ_COEFS; c++) reg_write(ctrl_limit_address(c), ctrl_limits(c, c + 1, c + 16) | ~limit_fields(c));
  for (int c = 0; c < BEQ_COEFS; c++) u_apb.expect_read(ctrl_limit_address(c), ctrl_limit_reset(c));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  for (int c = 0; c < BEQ_COEFS; c++)
    u_apb.expect_read(ctrl_limit_address(c), ctrl_adapted(c) ? ctrl_limits(c, c + 1, c + 16) : 32'h0);
  foreach (taps[t]) taps[t] = ctrl_adapted(t) ? t + 1 : tap_reset(t);
  ctrl_expect_set(taps, BEQ_COEF_L + 16, BEQ_COEF_H1 + 1);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, adapted_bits);
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'(1) << BEQ_IRQ_LIMIT);
  for (int c = 0; c < BEQ_COEFS; c++) reg_write(ctrl_limit_address(c), ctrl_limit_reset(c));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  ctrl_expect_set(taps, BEQ_COEF_L + 16, BEQ_COEF_H1 + 1);
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  reg_write(BEQ_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  ctrl_expect_adapt_reset();

  // commit, then a coefficient reset over pending writes. The h1 limits
  // written beside them load at the reset and clamp its h1.
  foreach (taps[t]) begin
    taps[t] = 45 * t - 230;
    other[t] = 400 - 70 * t;
  end
  ctrl_write_set(taps, 777, -21);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  ctrl_expect_set(taps, 777, -21);
  u_apb.expect_read(BEQ_REG_COMMIT, 32'h0);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  reg_write(ctrl_limit_address(BEQ_COEF_H1), ctrl_limits(BEQ_COEF_H1, 16, 32));
  ctrl_write_set(other, 900, 90);
  reg_write(BEQ_REG_COMMIT, 32'h2);
  ctrl_expect_reset_set(16);
  u_apb.expect_read(ctrl_limit_address(BEQ_COEF_H1), ctrl_limits(BEQ_COEF_H1, 16, 32));
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_H1);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  ctrl_expect_reset_set(16);

  // both bits: the coefficient reset wins, and the reset limits written
  // before it load with it
  reg_write(ctrl_limit_address(BEQ_COEF_H1), ctrl_limit_reset(BEQ_COEF_H1));
  ctrl_write_set(taps, 777, -21);
  reg_write(BEQ_REG_COMMIT, 32'h3);
  ctrl_expect_reset_set();
  u_apb.expect_read(ctrl_limit_address(BEQ_COEF_H1), ctrl_limit_reset(BEQ_COEF_H1));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  ctrl_expect_reset_set();
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  reg_write(BEQ_REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // only a coefficient written after the reset loads
  reg_write(BEQ_REG_H1, h1_word(-5));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  ctrl_expect_reset_set(-5);
  u_apb.expect_read(BEQ_REG_COMMIT, 32'h0);
  ctrl_expect_adapt_reset();
endtask

task automatic ctrl_test_build_report();
  logic [31:0] expected_build = 32'(LANES) | (32'(FFE_POST) << 8) | (32'(MLSD != 0) << 12) | (32'(FFE_POST + 3) << 16);
  logic [31:0] build;
  bit          error;
  u_apb.expect_read(BEQ_REG_ID, ID_VALUE);
  reg_read(BEQ_REG_BUILD, build);
  check(build == expected_build, $sformatf("BUILD 0x%08h, expected 0x%08h", build, expected_build));
  $display("build: LANES %0d, MLSD %0d, FFE_POST %0d, BUILD reads 0x%08h", LANES, MLSD, FFE_POST, build);
  u_apb.expect_read(BEQ_REG_MODE, {31'd0, MLSD != 0});
  u_apb.expect_read(BEQ_REG_STATUS, {31'd0, MLSD != 0});
  if (MLSD == 0) begin
    reg_write_raw(BEQ_REG_MODE, 32'h1, error);
    check(error, "MODE = 1 accepted in a build without the MLSD");
    u_apb.expect_read(BEQ_REG_MODE, 32'h0);
    u_apb.expect_read(BEQ_REG_STATUS, 32'h0);
    reg_write(BEQ_REG_MODE, 32'h0);
    u_apb.expect_read(BEQ_REG_MODE, 32'h0);
  end else begin
    reg_write(BEQ_REG_MODE, 32'h0);
    u_apb.expect_read(BEQ_REG_MODE, 32'h0);
    settle_mode();
    reg_write(BEQ_REG_MODE, 32'h1);
    u_apb.expect_read(BEQ_REG_MODE, 32'h1);
    settle_mode();
  end
  u_apb.expect_read(BEQ_REG_ID, ID_VALUE);
  u_apb.expect_read(BEQ_REG_BUILD, expected_build);
endtask

// INTERRUPTS
// L pinned at 160 by limits of 160 to 160 and the fast step shift at 0, so
// that an update of L that moves it at all clamps. The words have every
// sample at 60, so every sampled symbol decides +3 with an error of 0 and
// the update sum of L is never 0, whatever the number of sampled lanes.
// Every other coefficient is masked, because at that step shift c(+1)
// reaches its reset limits in one update.

localparam int CTRL_FLAT_SAMPLE = 60;

localparam int CTRL_L_PIN = 160;
localparam logic [31:0] CTRL_GEAR_STEP0 = 32'h0800_0080;

task automatic ctrl_expect_irq(input bit expected, input string where);
  check(irq === expected, $sformatf("irq %b after edge %0d (%s), expected %b", irq, edge_count, where, expected));
endtask

task automatic ctrl_test_irq_basic();
  longint      n;
  longint      b;
  longint      c;
  logic [31:0] flags_read;
  bit          read_error;

  ctrl_expect_irq(1'b0, "after reset");
  reg_write(BEQ_REG_ADAPT_GEAR, CTRL_GEAR_STEP0);
  reg_write(BEQ_REG_ADAPT_MASK, ctrl_adapted_bits() & ~(32'(1) << BEQ_COEF_L));

  // a commit that clamps, with the interrupt disabled
  reg_write(ctrl_limit_address(BEQ_COEF_L), ctrl_limits(BEQ_COEF_L, CTRL_L_PIN, CTRL_L_PIN));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(LEVEL_RESET));
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  b = u_apb.done_edge;
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(CTRL_L_PIN));
  u_apb.expect_read(ctrl_limit_address(BEQ_COEF_L), ctrl_limits(BEQ_COEF_L, CTRL_L_PIN, CTRL_L_PIN));
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_L);
  ctrl_expect_irq(1'b0, "IRQ_ENABLE 0");
  reg_write(BEQ_REG_IRQ_STATUS, 32'h2);
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);

  // the flags of a commit clamp rise one edge after it
  reg_write(BEQ_REG_LEVEL, 32'd40);
  reg_write_at(edge_count + 4, BEQ_REG_COMMIT, 32'h1);
  b = u_apb.done_edge;
  check(edge_count == b, "bench: COMMIT write returned late");
  u_apb.transfer(1'b0, BEQ_REG_LIMIT_FLAGS, 32'h0, flags_read, read_error);
  check(u_apb.done_edge == b + 2 && flags_read == 32'(1) << BEQ_COEF_L && !read_error,
        $sformatf("LIMIT_FLAGS 0x%08h at edge %0d after a commit clamp at edge %0d", flags_read, u_apb.done_edge, b));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(CTRL_L_PIN));
  reg_write(BEQ_REG_IRQ_STATUS, 32'h2);
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);

  // an update that clamps, with the interrupt disabled
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h1);
  ctrl_flat_word(CTRL_FLAT_SAMPLE, n);
  for (longint m = n; m <= n + 14; m++) begin
    wait_edge(m);
    ctrl_expect_irq(1'b0, "IRQ_ENABLE 0");
  end
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_L);
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(CTRL_L_PIN));

  // enabling raises irq one edge after the write
  reg_write(BEQ_REG_IRQ_ENABLE, 32'h2);
  c = u_apb.done_edge;
  check(edge_count == c, "bench: IRQ_ENABLE write returned late");
  ctrl_expect_irq(1'b0, "IRQ_ENABLE write edge");
  cycles(1);
  ctrl_expect_irq(1'b1, "edge after the IRQ_ENABLE write");

  // W1C: zeros keep, a one clears
  reg_write(BEQ_REG_IRQ_STATUS, 32'h5);
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);
  ctrl_expect_irq(1'b1, "W1C write of the other bits");
  reg_write(BEQ_REG_LIMIT_FLAGS, ~(32'(1) << BEQ_COEF_L));
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_L);
  reg_write(BEQ_REG_IRQ_STATUS, 32'h2);
  ctrl_expect_irq(1'b1, "IRQ_STATUS clearing edge");
  cycles(1);
  ctrl_expect_irq(1'b0, "edge after the clearing write");
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h0);
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_L);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);

  // the LIMIT event of an update at n + 12 and irq at n + 13
  ctrl_flat_word(CTRL_FLAT_SAMPLE, n);
  for (longint m = n; m <= n + 12; m++) begin
    wait_edge(m);
    ctrl_expect_irq(1'b0, $sformatf("word at edge %0d", n));
  end
  wait_edge(n + 13);
  ctrl_expect_irq(1'b1, $sformatf("update of word %0d clamped at edge %0d", n, n + 12));
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_L);
  reg_write(BEQ_REG_IRQ_STATUS, 32'h2);
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  cycles(1);
  ctrl_expect_irq(1'b0, "after clearing");

  // the LIMIT event of a commit at b + 1 and irq at b + 2
  reg_write(BEQ_REG_LEVEL, 32'd900);
  reg_write_at(edge_count + 4, BEQ_REG_COMMIT, 32'h1);
  b = u_apb.done_edge;
  ctrl_expect_irq(1'b0, $sformatf("commit at edge %0d", b));
  cycles(1);
  ctrl_expect_irq(1'b0, $sformatf("edge after the commit at edge %0d", b));
  cycles(1);
  ctrl_expect_irq(1'b1, $sformatf("commit at edge %0d clamped", b));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(CTRL_L_PIN));
  reg_write(BEQ_REG_IRQ_STATUS, 32'h2);
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  cycles(1);
  ctrl_expect_irq(1'b0, "after clearing");

  // a clearing write at the edge of the event loses
  ctrl_flat_word(CTRL_FLAT_SAMPLE, n);
  reg_write_at(n + 12, BEQ_REG_IRQ_STATUS, 32'h2);
  cycles(1);
  ctrl_expect_irq(1'b1, "event at the edge of the clearing write");
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);

  // disabling lowers irq one edge after the write
  reg_write(BEQ_REG_IRQ_ENABLE, 32'h0);
  ctrl_expect_irq(1'b1, "IRQ_ENABLE clearing edge");
  cycles(1);
  ctrl_expect_irq(1'b0, "edge after IRQ_ENABLE cleared");
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);

  // reset with irq high
  reg_write(BEQ_REG_IRQ_ENABLE, 32'h7);
  cycles(1);
  ctrl_expect_irq(1'b1, "before reset");
  reset_assert();
  ctrl_expect_irq(1'b0, "reset asserted");
  cycles(3);
  ctrl_expect_irq(1'b0, "in reset");
  reset_release();
  cycles(2);
  ctrl_expect_irq(1'b0, "after reset");
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h0);
  u_apb.expect_read(BEQ_REG_IRQ_ENABLE, 32'h0);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  u_apb.expect_read(ctrl_limit_address(BEQ_COEF_L), ctrl_limit_reset(BEQ_COEF_L));
  u_apb.expect_read(BEQ_REG_LEVEL, 32'(LEVEL_RESET));
endtask

// LIMITS IN FORCE
// Adaptation in traffic, then frozen so that the active set holds still and
// reads exactly. Limits written below the live values stay shadows until the
// commit, which clamps every adapted coefficient of the new set, written or
// held, into the limits it loads. The checker holds every set in use within
// the limits in force throughout.

task automatic ctrl_read_set(output int taps[BEQ_MAX_TAPS], output int level, output int h1);
  logic [31:0] data;
  foreach (taps[t]) begin
    taps[t] = 0;
    if (t < TAPS) begin
      reg_read(tap_address(t), data);
      taps[t] = int'($signed(data[9:0]));
    end
  end
  reg_read(BEQ_REG_LEVEL, data);
  level = int'(data[9:0]);
  reg_read(BEQ_REG_H1, data);
  h1 = int'($signed(data[7:0]));
endtask

function automatic int ctrl_clamp(int value, int lower, int upper);
  if (value > upper) value = upper;
  if (value < lower) value = lower;
  return value;
endfunction

task automatic ctrl_test_limit_commit();
  int          taps[BEQ_MAX_TAPS];
  int          lower[BEQ_COEFS];
  int          upper[BEQ_COEFS];
  int          level;
  int          h1;
  int          expected_taps[BEQ_MAX_TAPS];
  int          expected_level;
  int          expected_h1;
  logic [31:0] flags;
  logic [31:0] data;
  int          post = BEQ_FFE_PRE + 1;
  int          pre = BEQ_FFE_PRE - 1;
  longint      b;

  reg_write(BEQ_REG_IRQ_ENABLE, 32'h2);
  ctrl_traffic_start();
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h1);
  cycles(400);

  // a limit below the live L, written while adapting
  adapt_freeze = 1'b1;
  cycles(BEQ_LAT_UPDATE + 4);
  ctrl_read_set(taps, level, h1);
  $display("live set: L %0d, h1 %0d, c(-1) %0d, c(+1) %0d", level, h1, taps[pre], taps[post]);
  check(level > 60, $sformatf("L %0d after adapting, too low for a limit below it", level));
  adapt_freeze = 1'b0;
  reg_write(ctrl_limit_address(BEQ_COEF_L), ctrl_limits(BEQ_COEF_L, 0, level - 40));
  cycles(200);
  u_apb.expect_read(ctrl_limit_address(BEQ_COEF_L), ctrl_limit_reset(BEQ_COEF_L));
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'h0);
  check(irq === 1'b0, "irq before the commit of the limit");

  // frozen again: the commit loads the limit and clamps the held L
  adapt_freeze = 1'b1;
  cycles(BEQ_LAT_UPDATE + 4);
  ctrl_read_set(taps, level, h1);
  foreach (lower[c]) begin
    lower[c] = -512;
    upper[c] = 511;
  end
  lower[BEQ_COEF_L] = 0;
  upper[BEQ_COEF_L] = level - 40;
  if (upper[BEQ_COEF_L] < 0) upper[BEQ_COEF_L] = 0;
  reg_write(ctrl_limit_address(BEQ_COEF_L), ctrl_limits(BEQ_COEF_L, lower[BEQ_COEF_L], upper[BEQ_COEF_L]));
  reg_write_at(edge_count + 4, BEQ_REG_COMMIT, 32'h1);
  b = u_apb.done_edge;
  check(irq === 1'b0, "irq at the commit edge");
  cycles(1);
  check(irq === 1'b0, "irq one edge after the commit");
  cycles(1);
  check(irq === 1'b1, $sformatf("irq two edges after the commit at edge %0d that clamped L", b));
  expected_taps = taps;
  expected_level = upper[BEQ_COEF_L];
  ctrl_expect_set(expected_taps, expected_level, h1);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_L);
  u_apb.expect_read(ctrl_limit_address(BEQ_COEF_L), ctrl_limits(BEQ_COEF_L, lower[BEQ_COEF_L], upper[BEQ_COEF_L]));
  reg_write(BEQ_REG_LIMIT_FLAGS, 32'hFFFF_FFFF);
  reg_write(BEQ_REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // one commit with: L written beyond its limit, c(+1) written beyond a limit
  // written beside it, c(-1) written inside its new limits, h1 held under
  // crossed limits, c(-2) held under limits that leave it alone
  lower[post] = -5;
  upper[post] = 5;
  lower[pre] = taps[pre] - 3;
  upper[pre] = taps[pre] + 3;
  lower[BEQ_COEF_H1] = 10;
  upper[BEQ_COEF_H1] = -10;
  lower[0] = taps[0] - 100;
  upper[0] = taps[0] + 100;
  reg_write(ctrl_limit_address(post), ctrl_limits(post, lower[post], upper[post]));
  reg_write(ctrl_limit_address(pre), ctrl_limits(pre, lower[pre], upper[pre]));
  reg_write(ctrl_limit_address(BEQ_COEF_H1), ctrl_limits(BEQ_COEF_H1, lower[BEQ_COEF_H1], upper[BEQ_COEF_H1]));
  reg_write(ctrl_limit_address(0), ctrl_limits(0, lower[0], upper[0]));
  reg_write(BEQ_REG_LEVEL, level_word(1000));
  reg_write(tap_address(post), tap_word(300));
  reg_write(tap_address(pre), tap_word(taps[pre] + 2));
  ctrl_expect_set(expected_taps, expected_level, h1);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  expected_level = ctrl_clamp(1000, lower[BEQ_COEF_L], upper[BEQ_COEF_L]);
  expected_taps[post] = ctrl_clamp(300, lower[post], upper[post]);
  expected_taps[pre] = taps[pre] + 2;
  expected_taps[0] = ctrl_clamp(taps[0], lower[0], upper[0]);
  expected_h1 = ctrl_clamp(h1, lower[BEQ_COEF_H1], upper[BEQ_COEF_H1]);
  flags = (32'(1) << BEQ_COEF_L) | (32'(1) << post);
  if (expected_h1 != h1) flags |= 32'(1) << BEQ_COEF_H1;
  ctrl_expect_set(expected_taps, expected_level, expected_h1);
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, flags);
  u_apb.expect_read(BEQ_REG_IRQ_STATUS, 32'h2);
  for (int c = 0; c < BEQ_COEFS; c++)
    if (c == post || c == pre || c == 0 || c == BEQ_COEF_H1 || c == BEQ_COEF_L)
      u_apb.expect_read(ctrl_limit_address(c), ctrl_limits(c, lower[c], upper[c]));

  // adapting again under the new limits
  adapt_freeze = 1'b0;
  cycles(400);
  adapt_freeze = 1'b1;
  cycles(BEQ_LAT_UPDATE + 4);
  ctrl_read_set(taps, level, h1);
  $display("after adapting under the limits: L %0d (upper %0d), h1 %0d, c(-1) %0d, c(+1) %0d", level,
           upper[BEQ_COEF_L], h1, taps[pre], taps[post]);
  check(level <= upper[BEQ_COEF_L], $sformatf("L %0d above its upper limit %0d", level, upper[BEQ_COEF_L]));
  check(h1 == lower[BEQ_COEF_H1], $sformatf("h1 %0d under crossed limits, expected the lower one %0d", h1,
                                            lower[BEQ_COEF_H1]));
  check(taps[post] >= lower[post] && taps[post] <= upper[post], $sformatf("c(+1) %0d outside -5 to 5", taps[post]));
  check(taps[pre] >= lower[pre] && taps[pre] <= upper[pre],
        $sformatf("c(-1) %0d outside %0d to %0d", taps[pre], lower[pre], upper[pre]));
  reg_read(BEQ_REG_LIMIT_FLAGS, data);
  check(data[BEQ_COEF_L] && data[BEQ_COEF_H1], $sformatf("LIMIT_FLAGS 0x%08h after adapting against L and h1 limits",
                                                        data));
  ctrl_traffic_stop();
  check(u_dut.u_top_checker.limit_violation == '0, "checker: a coefficient outside its limits at the end");
endtask

// POWER TESTS

// Adaptation in traffic under tight limits of h1 and c(1), frozen by the
// port, adapting again, in a gap of invalid words, then disabled. From 12
// edges after the last adaptation word the update path must not load, except
// at the edge of a commit or coefficient reset.
task automatic ctrl_test_power_freeze();
  longint enabled, last_word, frozen_until, commit_edge, gap_word, gap_until, disabled, reset_edge, stop;
  longint edges, high, edges_total, high_total, adapting_edges;
  logic [31:0] data;

  ctrl_record_start();
  reg_write(ctrl_limit_address(BEQ_COEF_H1), ctrl_limits(BEQ_COEF_H1, -3, 3));
  reg_write(ctrl_limit_address(BEQ_FFE_PRE + 1), ctrl_limits(BEQ_FFE_PRE + 1, -2, 2));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  ctrl_traffic_start();
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h1);
  enabled = u_apb.done_edge;
  cycles(150);

  // tighter limits, and h1 committed above them, so that the commit clamps it
  reg_write(ctrl_limit_address(BEQ_COEF_H1), ctrl_limits(BEQ_COEF_H1, 0, 1));
  reg_write(BEQ_REG_H1, 32'd5);
  reg_write(BEQ_REG_COMMIT, 32'h1);
  cycles(150);
  u_apb.expect_read(BEQ_REG_ADAPT_STATUS, 32'h1, 32'h1);

  // frozen, with a commit
  adapt_freeze = 1'b1;
  last_word = edge_count;
  cycles(150);
  u_apb.expect_read(BEQ_REG_ADAPT_STATUS, 32'h0, 32'h1);
  reg_read(BEQ_REG_H1, data);
  check(data == 32'd0 || data == 32'd1, $sformatf("H1 0x%08h after adapting within limits 0 to 1", data));
  u_apb.expect_read(BEQ_REG_LIMIT_FLAGS, 32'(1) << BEQ_COEF_H1, 32'(1) << BEQ_COEF_H1);
  reg_read(tap_address(BEQ_FFE_PRE + 1), data);
  check($signed(data) >= -2 && $signed(data) <= 2, $sformatf("c(1) 0x%08h after adapting within limits -2 to 2", data));
  reg_write(tap_address(1), tap_word(5));
  reg_write(BEQ_REG_COMMIT, 32'h1);
  commit_edge = u_apb.done_edge;
  u_apb.expect_read(tap_address(1), tap_word(5));
  cycles(600);
  frozen_until = edge_count;
  adapt_freeze = 1'b0;
  cycles(200);

  // a gap of invalid words, from the last valid word that the driver presented
  ctrl_valid = 1'b0;
  cycles(100);
  gap_until = edge_count;
  gap_word = gap_until;
  while (!sampled_valid(gap_word)) gap_word--;
  ctrl_valid = 1'b1;
  cycles(100);

  // disabled, with a coefficient reset
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h0);
  disabled = u_apb.done_edge;
  cycles(150);
  u_apb.expect_read(BEQ_REG_ADAPT_STATUS, 32'h0, 32'h1);
  reg_write(BEQ_REG_COMMIT, 32'h2);
  reset_edge = u_apb.done_edge;
  ctrl_expect_reset_set();
  cycles(600);
  stop = edge_count;
  ctrl_traffic_stop();

  high = ctrl_gate_high(GATE_ADAPT, enabled + 1, last_word, adapting_edges);
  check(high > 0, "update path never enabled while adapting");
  $display("adaptation: update path enabled in %s while adapting", ctrl_percent(high, adapting_edges));

  high_total = 0;
  edges_total = 0;
  high = ctrl_gate_high(GATE_ADAPT, last_word + 12, commit_edge - 1, edges);
  high_total += high;
  edges_total += edges;
  high = ctrl_gate_high(GATE_ADAPT, commit_edge + 1, frozen_until, edges);
  high_total += high;
  edges_total += edges;
  high = ctrl_gate_high(GATE_ADAPT, gap_word + 12, gap_until, edges);
  high_total += high;
  edges_total += edges;
  high = ctrl_gate_high(GATE_ADAPT, disabled + 12, reset_edge - 1, edges);
  high_total += high;
  edges_total += edges;
  high = ctrl_gate_high(GATE_ADAPT, reset_edge + 1, stop, edges);
  high_total += high;
  edges_total += edges;
  check(edges_total > 1000, $sformatf("only %0d cycles looked at", edges_total));
  check(high_total == 0, $sformatf("update path enabled in %0d cycles frozen or disabled", high_total));
  $display("power adaptation: update path enabled in %s frozen or disabled with no commit, target 0%%",
           ctrl_percent(high_total, edges_total));
  $display("update path at the commit edge %0d: %b, at the coefficient reset edge %0d: %b", commit_edge,
           ctrl_gates[commit_edge][GATE_ADAPT], reset_edge, ctrl_gates[reset_edge][GATE_ADAPT]);
  check(u_dut.u_top_checker.adapt_idle_on == 0,
        $sformatf("checker counted %0d enabled cycles of %0d without adaptation", u_dut.u_top_checker.adapt_idle_on,
                  u_dut.u_top_checker.adapt_idle_cycles));
endtask

// DFE mode with traffic and adaptation running: the MLSD must not load
// outside switches. Then THR_EN cleared: the threshold compare must not load
// from the third edge after the write.
task automatic ctrl_test_power_dfe_mode();
  longint start, steady, thr_off, thr_on, stop;
  longint edges, high;
  int     nonzero = 0;

  ctrl_record_start();
  ctrl_traffic_start();
  start = edge_count;
  reg_write(BEQ_REG_ADAPT_CTRL, 32'h21);
  if (MLSD != 0) begin
    cycles(100);
    high = ctrl_gate_high(GATE_MLSD, start + 1, edge_count, edges);
    check(high > 0, "MLSD never enabled in MLSD mode");
    reg_write(BEQ_REG_MODE, 32'h0);
    steady = u_apb.done_edge + 1 + SWITCH_TO_DFE_LAST + 1;
  end else begin
    steady = start + 1;
  end
  cycles(1500);

  // threshold compare
  high = ctrl_gate_high(GATE_THR, start + 1, edge_count, edges);
  check(high > 0, "threshold compare never enabled with THR_EN set");
  reg_write(BEQ_REG_CTRL, 32'h0);
  thr_off = u_apb.done_edge;
  cycles(400);
  reg_write(BEQ_REG_CTRL, 32'h1);
  thr_on = u_apb.done_edge;
  cycles(50);
  stop = edge_count;
  ctrl_traffic_stop();

  high = ctrl_gate_high(GATE_MLSD, steady, stop, edges);
  check(edges > 1500, $sformatf("only %0d DFE mode cycles looked at", edges));
  check(high == 0, $sformatf("MLSD enabled in %0d cycles in DFE mode", high));
  $display("power mlsd: MLSD enabled in %s in DFE mode outside switches, target 0%%", ctrl_percent(high, edges));
  check(u_dut.u_top_checker.dfe_mlsd_on == 0,
        $sformatf("checker counted %0d MLSD enabled cycles of %0d in DFE mode", u_dut.u_top_checker.dfe_mlsd_on,
                  u_dut.u_top_checker.dfe_cycles));

  high = ctrl_gate_high(GATE_THR, thr_off + 3, thr_on, edges);
  check(high == 0, $sformatf("threshold compare enabled in %0d cycles with THR_EN 0", high));
  $display("power threshold: compare enabled in %s with THR_EN 0", ctrl_percent(high, edges));
  for (longint m = thr_off + 2; m <= thr_on + 1; m++)
    if (ctrl_dfe_valid.exists(m) && ctrl_dfe_valid[m] && !ctrl_err_zero[m]) nonzero++;
  check(nonzero == 0, $sformatf("%0d words with error bits while the compare was disabled", nonzero));
endtask

// Windows of 4 words every 128 after a long disabled stretch, then disabled
// again. Outside a window word's monitor edge n + 10 to its last result edge
// n + 44 the monitors must not load.
// Sum of squared errors of the sampled lanes of some words, with the reset
// coefficients: y = 2x, P = 0 and L = 128, in quarter y LSBs.
function automatic longint ctrl_reset_set_errors(longint words[$]);
  longint sum = 0;
  foreach (words[w]) begin
    longint n = words[w];
    int     valid_before = 0;
    foreach (stream_valid[m]) if (m < n && stream_valid[m]) valid_before++;
    for (int i = 0; i < LANES / 16; i++) begin
      int l = 16 * i + valid_before % 16;
      int z = 8 * int'($signed(ctrl_words[n][7*l+:7]));
      int a = 2 * ((z >= -2 * LEVEL_RESET) + (z >= 0) + (z >= 2 * LEVEL_RESET)) - 3;
      int e = z - LEVEL_RESET * a;
      if (e < 0) e = -e;
      if (e > BEQ_ERR_SAT) e = BEQ_ERR_SAT;
      sum += e * e;
    end
  end
  return sum;
endfunction

localparam int CTRL_WIN_LOG2 = 2;
localparam int CTRL_PERIOD_LOG2 = 7;
localparam int CTRL_MON_TAIL = 34;

task automatic ctrl_test_power_monitor();
  longint start, enabled, disabled, stop, count = 0;
  longint edges = 0, high = 0, window_edges, window_high, edges_off, high_off;
  int     windows = 0;
  longint window_words[$];
  longint last_window[$];
  logic [31:0] mon_ctrl = (CTRL_PERIOD_LOG2 << BEQ_MON_PERIOD_LSB) | (CTRL_WIN_LOG2 << BEQ_MON_WIN_LSB);
  bit     allowed[longint];

  ctrl_record_start();
  ctrl_traffic_start();
  start = edge_count;
  cycles(300);
  reg_write(BEQ_REG_MON_CTRL, mon_ctrl | 32'h1);
  enabled = u_apb.done_edge;
  cycles(5 * (1 << CTRL_PERIOD_LOG2) + 50);
  reg_write(BEQ_REG_MON_CTRL, mon_ctrl);
  disabled = u_apb.done_edge;
  cycles(200);
  stop = edge_count;
  ctrl_traffic_stop();

  // windows from the specification, and the edges at which the word count
  // starts and returns to 0
  allowed[enabled + 1] = 1;
  allowed[disabled + 1] = 1;
  for (longint t = enabled + 1; t <= disabled; t++) begin
    if (!sampled_valid(t - BEQ_LAT_MON)) continue;
    if (count % (1 << CTRL_PERIOD_LOG2) < (1 << CTRL_WIN_LOG2)) begin
      for (longint m = t; m <= t + CTRL_MON_TAIL; m++) allowed[m] = 1;
      if (count % (1 << CTRL_PERIOD_LOG2) == 0) window_words.delete();
      window_words.push_back(t - BEQ_LAT_MON);
      if (count % (1 << CTRL_PERIOD_LOG2) == (1 << CTRL_WIN_LOG2) - 1) begin
        windows++;
        last_window = window_words;
      end
    end
    count++;
  end

  high_off = ctrl_gate_high(GATE_MON, start + 1, enabled, edges_off);
  window_high = 0;
  window_edges = 0;
  for (longint m = enabled + 1; m <= stop; m++) begin
    if (!ctrl_gates.exists(m)) continue;
    if (allowed.exists(m)) begin
      window_edges++;
      if (ctrl_gates[m][GATE_MON] === 1'b1) window_high++;
    end else begin
      edges++;
      if (ctrl_gates[m][GATE_MON] !== 1'b0) high++;
    end
  end
  check(high_off == 0, $sformatf("monitors enabled in %0d cycles with MON_CTRL.EN 0", high_off));
  check(high == 0, $sformatf("monitors enabled in %0d cycles between windows", high));
  check(window_high > 0, "monitors never enabled in a window");
  check(edges > 400, $sformatf("only %0d cycles between windows looked at", edges));
  $display("power monitor: enabled in %s with EN 0 and in %s between windows, %s in windows",
           ctrl_percent(high_off, edges_off), ctrl_percent(high, edges), ctrl_percent(window_high, window_edges));
  u_apb.expect_read(BEQ_REG_MON_STATUS, 32'(windows));
  u_apb.expect_read(BEQ_REG_MSE, 32'(ctrl_reset_set_errors(last_window)));
  check(u_dut.u_top_checker.mon_idle_on == 0,
        $sformatf("checker counted %0d monitor enabled cycles of %0d outside windows", u_dut.u_top_checker.mon_idle_on,
                  u_dut.u_top_checker.mon_idle_cycles));
endtask

// DISPATCH

task automatic run_ctrl_test(input string name, output bit known);
  known = 1;
  case (name)
    "reg_adapt_reset": ctrl_test_reg_adapt_reset();
    "build_report":    ctrl_test_build_report();
    "irq_basic":       ctrl_test_irq_basic();
    "limit_commit":    ctrl_test_limit_commit();
    "power_freeze":    ctrl_test_power_freeze();
    "power_dfe_mode":  ctrl_test_power_dfe_mode();
    "power_monitor":   ctrl_test_power_monitor();
    default:           known = 0;
  endcase
endtask
