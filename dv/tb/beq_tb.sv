`timescale 1ps / 1fs

module beq_tb #(
  parameter int LANES = 112,
  parameter int MLSD = 1,
  parameter int FFE_POST = 5
);

  `include "beq_defs.vh"
  `include "beq_regs.vh"

  localparam realtime PERIOD = 2108.0;
  localparam int TAPS = FFE_POST + 3;
  localparam int LAT_DFE = BEQ_LAT_DFE;            // 9
  localparam int LAT_DATA_DFE = BEQ_LAT_DATA_DFE;  // 10
  localparam int LAT_DATA_MLSD = BEQ_LAT_DATA_MLSD;  // 42
  localparam int SWITCH_GAP_FIRST = 15;            // data valid low from e + 15
  localparam int SWITCH_TO_MLSD_LAST = 46;         // to MLSD in progress to e + 46
  localparam int SWITCH_TO_DFE_LAST = 31;          // to DFE in progress to e + 31
  localparam int DROPPED_WORDS = LAT_DATA_MLSD - LAT_DATA_DFE;
  localparam bit MODE_RESET = (MLSD != 0);
  localparam int PATH_DFE = 0;
  localparam int PATH_MLSD = 1;
  localparam int PATH_GAP = 2;

  string test_name = "reg_reset";
  string case_dir = "build/beq/cases";
  bit    verbose = 0;

  // CLOCK, RESET AND STATIC INPUTS

  logic rx_clk = 1'b0;
  logic rx_rst_n = 1'b1;
  logic test_en = 1'b0;
  logic adapt_freeze = 1'b0;
  logic [7*LANES-1:0] adc_data = '0;
  logic adc_valid = 1'b0;
  logic [6:0] dac_code = '0;

  initial forever #(PERIOD / 2.0) rx_clk = ~rx_clk;

  // Rising edges are numbered from 1. Between a rising edge and the next
  // one, edge_count holds the number of the last edge.
  longint edge_count = 0;
  always @(posedge rx_clk) edge_count <= edge_count + 1;

  // DUT

  wire [2*LANES-1:0] dfe_dec;
  wire [LANES-1:0]   dfe_err;
  wire [LANES-1:0]   dfe_esign;
  wire               dfe_valid;
  wire [2*LANES-1:0] pcs_dec;
  wire               pcs_valid;
  wire               psel;
  wire               penable;
  wire               pwrite;
  wire [11:0]        paddr;
  wire [31:0]        pwdata;
  wire [31:0]        prdata;
  wire               pready;
  wire               pslverr;
  wire               irq;

  beq_top #(
    .LANES   (LANES),
    .MLSD    (MLSD),
    .FFE_POST(FFE_POST)
  ) u_dut (
    .rx_clk      (rx_clk),
    .rx_rst_n    (rx_rst_n),
    .test_en     (test_en),
    .adc_data    (adc_data),
    .adc_valid   (adc_valid),
    .dac_code    (dac_code),
    .dfe_dec     (dfe_dec),
    .dfe_err     (dfe_err),
    .dfe_esign   (dfe_esign),
    .dfe_valid   (dfe_valid),
    .pcs_dec     (pcs_dec),
    .pcs_valid   (pcs_valid),
    .adapt_freeze(adapt_freeze),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq)
  );

  beq_apb_bfm u_apb (
    .pclk       (rx_clk),
    .edge_number(edge_count),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr)
  );

  beq_case_reader #(
    .LANES   (LANES),
    .FFE_POST(FFE_POST)
  ) u_case ();

  // ERROR ACCOUNTING

  int     errors = 0;
  longint checks = 0;
  int     reported = 0;
  int     report_limit = 20;
  longint max_cycles = 0;
  bit     fixed_watchdog = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Port mismatches are all counted, and only the first few are printed.
  function automatic void mismatch(input string what);
    errors++;
    if (reported < report_limit) $error("%s", what);
    else if (reported == report_limit) $display("further mismatches are counted but not printed");
    reported++;
  endfunction

  function automatic int total_errors();
    return errors + u_apb.errors;
  endfunction

  function automatic longint total_checks();
    return checks + u_apb.checks;
  endfunction

  task automatic finish_test();
    int total;
    total = total_errors();
    $display("checks %0d, errors %0d, edges %0d", total_checks(), total, edge_count);
    if (total_checks() == 0) begin
      $error("test %s made no checks", test_name);
      total++;
    end
    if (total == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, total);
    $finish;
  endtask

  task automatic fail_now(input string why);
    errors++;
    $error("%s", why);
    finish_test();
  endtask

  always @(posedge rx_clk) begin
    if (max_cycles > 0 && edge_count >= max_cycles) begin
      $error("watchdog: no end after %0d cycles", max_cycles);
      $display("TEST %s FAILED (%0d errors)", test_name, total_errors() + 1);
      $finish;
    end
  end

  // TIME

  // Returns in the low phase that follows edge n.
  task automatic wait_edge(input longint n);
    if (edge_count > n) begin
      errors++;
      $error("bench schedule late: edge %0d wanted, now %0d", n, edge_count);
      return;
    end
    while (edge_count < n || rx_clk !== 1'b0) @(negedge rx_clk);
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge rx_clk);
  endtask

  // STREAM RECORD
  // What the bench presented at each sampling edge: the case word index
  // (-1 for words without expected values) and the valid.

  int stream_word[longint];
  bit stream_valid[longint];

  function automatic bit sampled_valid(longint n);
    return stream_valid.exists(n) ? stream_valid[n] : 1'b0;
  endfunction

  function automatic int sampled_word(longint n);
    return stream_word.exists(n) ? stream_word[n] : -1;
  endfunction

  // MODE PREDICTION
  // A switch starts at the first edge at which the MODE register differs
  // from the mode in use and no switch is in progress.

  longint mode_write_edge[$];
  bit     mode_write_value[$];
  bit     mode_register = MODE_RESET;
  bit     mode_in_use = MODE_RESET;
  longint switch_busy_until = -1;
  longint switch_edge[$];
  bit     switch_to_mlsd[$];
  longint drop_event_edge[$];
  longint drop_clear_edge = -1;
  int     switches_to_mlsd = 0;
  int     switches_to_dfe = 0;

  function automatic void predict_mode(longint m);
    while (mode_write_edge.size() > 0 && mode_write_edge[0] <= m - 1) begin
      mode_register = mode_write_value[0];
      void'(mode_write_edge.pop_front());
      void'(mode_write_value.pop_front());
    end
    if (m > switch_busy_until && mode_register != mode_in_use) begin
      switch_edge.push_back(m);
      switch_to_mlsd.push_back(mode_register);
      mode_in_use = mode_register;
      if (mode_register) begin
        switch_busy_until = m + SWITCH_TO_MLSD_LAST;
        switches_to_mlsd++;
      end else begin
        switch_busy_until = m + SWITCH_TO_DFE_LAST;
        switches_to_dfe++;
        for (int j = 0; j < DROPPED_WORDS; j++)
          if (sampled_valid(m - LAT_DATA_MLSD + j)) drop_event_edge.push_back(m + j);
      end
      if (verbose) $display("edge %0d: switch to %s starts", m, mode_register ? "MLSD" : "DFE");
    end
  endfunction

  // Source of the data port at edge m.
  function automatic int data_path(longint m);
    int path = MODE_RESET ? PATH_MLSD : PATH_DFE;
    foreach (switch_edge[k]) begin
      if (switch_to_mlsd[k]) begin
        if (m >= switch_edge[k] + SWITCH_TO_MLSD_LAST + 1) path = PATH_MLSD;
        else if (m >= switch_edge[k] + SWITCH_GAP_FIRST) path = PATH_GAP;
      end else if (m >= switch_edge[k]) begin
        path = PATH_DFE;
      end
    end
    return path;
  endfunction

  // STATUS as held after edge m: the mode in use and a switch in progress.
  function automatic logic [1:0] expected_status(longint m);
    bit in_use = MODE_RESET;
    bit busy = 1'b0;
    foreach (switch_edge[k]) begin
      if (switch_edge[k] > m) break;
      in_use = switch_to_mlsd[k];
      busy = m <= switch_edge[k] + (switch_to_mlsd[k] ? SWITCH_TO_MLSD_LAST : SWITCH_TO_DFE_LAST);
    end
    return {busy, in_use};
  endfunction

  function automatic int expected_drop_count(longint n);
    int count = 0;
    foreach (drop_event_edge[i]) if (drop_event_edge[i] >= drop_clear_edge && drop_event_edge[i] <= n) count++;
    return count;
  endfunction

  // THRESHOLD ENABLE PREDICTION
  // A CTRL write at edge c applies to the error bits registered from c + 2.

  longint ctrl_write_edge[$];
  bit     ctrl_write_thr[$];

  function automatic bit thr_enabled(longint m);
    bit enabled = 1'b1;
    foreach (ctrl_write_edge[i]) if (ctrl_write_edge[i] <= m - 2) enabled = ctrl_write_thr[i];
    return enabled;
  endfunction

  // MONITOR

  bit     monitor_data = 1;     // compare port contents with the case
  bit     adapt_checking = 0;   // active set and irq against the case
  longint stream_start = -1;    // sampling edge of stream word 0
  bit     in_reset = 0;
  int     reset_edges = 0;

  always @(posedge rx_clk) reset_edges <= (rx_rst_n === 1'b0 || in_reset) ? reset_edges + 1 : 0;
  longint reset_first_edge = -1;  // first rising edge after the release
  longint dfe_words = 0;
  longint pcs_words = 0;
  longint pcs_mlsd_words = 0;
  longint pcs_dfe_words = 0;
  longint err_forced_words = 0;
  longint dfe_port_symbol_errors = 0;
  longint mlsd_port_symbol_errors = 0;
  longint dfe_model_symbol_errors = 0;
  longint mlsd_model_symbol_errors = 0;
  longint dfe_symbols = 0;
  longint mlsd_symbols = 0;
  longint first_valid_sample = -1;
  longint first_dfe_valid = -1;
  longint first_pcs_valid = -1;
  longint dfe_valid_edges = 0;
  longint pcs_valid_edges = 0;

  function automatic int symbol_errors(logic [2*LANES-1:0] decided, logic [2*LANES-1:0] sent);
    int count = 0;
    for (int l = 0; l < LANES; l++) if (decided[2*l +: 2] !== sent[2*l +: 2]) count++;
    return count;
  endfunction

  function automatic void clear_counts();
    dfe_words = 0;
    pcs_words = 0;
    pcs_mlsd_words = 0;
    pcs_dfe_words = 0;
    err_forced_words = 0;
    dfe_port_symbol_errors = 0;
    mlsd_port_symbol_errors = 0;
    dfe_model_symbol_errors = 0;
    mlsd_model_symbol_errors = 0;
    dfe_symbols = 0;
    mlsd_symbols = 0;
    first_valid_sample = -1;
    first_dfe_valid = -1;
    first_pcs_valid = -1;
    dfe_valid_edges = 0;
    pcs_valid_edges = 0;
  endfunction

  function automatic void check_dfe_port(longint m);
    longint source = m - LAT_DFE;
    bit     expected_valid = sampled_valid(source);
    int     w = sampled_word(source);
    logic [LANES-1:0] expected_err;

    checks++;
    if (dfe_valid === 1'b1) begin
      dfe_valid_edges++;
      if (first_dfe_valid < 0) first_dfe_valid = m;
    end
    if (dfe_valid !== expected_valid) begin
      mismatch($sformatf("edge %0d: dfe_valid %b, expected %b (sampled at edge %0d, stream word %0d)",
                         m, dfe_valid, expected_valid, source, w));
      return;
    end
    if (!expected_valid) return;
    dfe_words++;
    if (!monitor_data || w < 0) begin
      if ($isunknown({dfe_dec, dfe_err, dfe_esign})) mismatch($sformatf("edge %0d: DFE port unknown while valid", m));
      return;
    end

    expected_err = thr_enabled(m) ? u_case.dfe_err[w] : '0;
    if (!thr_enabled(m)) err_forced_words++;
    if (dfe_dec !== u_case.dfe_dec[w])
      mismatch($sformatf("edge %0d word %0d: dfe_dec %h, expected %h", m, w, dfe_dec, u_case.dfe_dec[w]));
    if (dfe_err !== expected_err)
      mismatch($sformatf("edge %0d word %0d: dfe_err %h, expected %h (THR_EN %0d)", m, w, dfe_err, expected_err, thr_enabled(m)));
    if (dfe_esign !== u_case.dfe_esign[w])
      mismatch($sformatf("edge %0d word %0d: dfe_esign %h, expected %h", m, w, dfe_esign, u_case.dfe_esign[w]));
    dfe_port_symbol_errors += symbol_errors(dfe_dec, u_case.tx[w]);
    dfe_model_symbol_errors += symbol_errors(u_case.dfe_dec[w], u_case.tx[w]);
    dfe_symbols += LANES;
  endfunction

  function automatic void check_data_port(longint m);
    int     path = data_path(m);
    longint source = m - ((path == PATH_MLSD) ? LAT_DATA_MLSD : LAT_DATA_DFE);
    bit     expected_valid = (path == PATH_GAP) ? 1'b0 : sampled_valid(source);
    int     w = sampled_word(source);
    logic [2*LANES-1:0] expected;

    checks++;
    if (pcs_valid === 1'b1) begin
      pcs_valid_edges++;
      if (first_pcs_valid < 0) first_pcs_valid = m;
    end
    if (pcs_valid !== expected_valid) begin
      mismatch($sformatf("edge %0d: pcs_valid %b, expected %b (%s, sampled at edge %0d, stream word %0d)", m, pcs_valid,
                         expected_valid, path == PATH_GAP ? "switch gap" : path == PATH_MLSD ? "MLSD path" : "DFE path",
                         source, w));
      return;
    end
    if (!expected_valid) return;
    pcs_words++;
    if (path == PATH_MLSD) pcs_mlsd_words++;
    else pcs_dfe_words++;
    if (!monitor_data || w < 0) begin
      if ($isunknown(pcs_dec)) mismatch($sformatf("edge %0d: pcs_dec unknown while valid", m));
      return;
    end

    expected = (path == PATH_MLSD) ? u_case.mlsd_dec[w] : u_case.dfe_dec[w];
    if (pcs_dec !== expected)
      mismatch($sformatf("edge %0d word %0d: pcs_dec %h, expected %h (%s path)", m, w, pcs_dec, expected,
                         path == PATH_MLSD ? "MLSD" : "DFE"));
    if (path == PATH_MLSD) begin
      mlsd_port_symbol_errors += symbol_errors(pcs_dec, u_case.tx[w]);
      mlsd_model_symbol_errors += symbol_errors(u_case.mlsd_dec[w], u_case.tx[w]);
      mlsd_symbols += LANES;
    end
  endfunction

  always @(negedge rx_clk) begin
    if (rx_rst_n === 1'b0 || in_reset) begin
      // A random start can leave the reset synchronizer at 0 with no edge on
      // its output, so the valids are judged from the first clock edge in reset.
      if (reset_edges > 0 && (dfe_valid !== 1'b0 || pcs_valid !== 1'b0 || irq !== 1'b0))
        mismatch($sformatf("edge %0d: dfe_valid %b, pcs_valid %b, irq %b in reset", edge_count, dfe_valid, pcs_valid, irq));
      if (rx_rst_n === 1'b0 || edge_count < reset_first_edge + 1) begin
        if (pready !== 1'b0) mismatch($sformatf("edge %0d: PREADY %b in reset", edge_count, pready));
      end else begin
        // the block leaves reset at the second edge after the release
        in_reset = 0;
        if (pready !== 1'b1) mismatch($sformatf("edge %0d: PREADY %b after the block left reset", edge_count, pready));
      end
      checks++;
    end else if (edge_count > 0) begin
      predict_mode(edge_count);
      if (pready !== 1'b1) mismatch($sformatf("edge %0d: PREADY %b outside reset", edge_count, pready));
      check_dfe_port(edge_count);
      check_data_port(edge_count);
      if (adapt_checking) begin
        check_active_set(edge_count);
        check_irq(edge_count);
      end
    end
  end

  // ACTIVE SET AND IRQ
  // The coefficient nets after edge m hold the set that edge m + 1 samples
  // with word m + 1, and irq after edge m is the level of case edge m.

  int     eset_cursor = 0;
  int     irq_cursor = 0;
  longint set_checks = 0;
  longint irq_checks = 0;
  longint irq_high_edges = 0;
  int     set_changes_seen = 0;
  logic [31:0] read_value[longint];  // PRDATA of the case's reads, by case edge

  localparam int TAP_W = BEQ_COEF_W;
  localparam int LEVEL_W = BEQ_LEVEL_W;
  localparam int H1_W = BEQ_H1_W;

  function automatic string set_text(logic [TAP_W*BEQ_MAX_TAPS-1:0] taps, logic [LEVEL_W-1:0] level,
                                     logic [H1_W-1:0] h1);
    string text = "";
    for (int t = 0; t < TAPS; t++) text = {text, $sformatf("%0d ", $signed(taps[TAP_W*t +: TAP_W]))};
    return {text, $sformatf("L %0d h1 %0d", level, $signed(h1))};
  endfunction

  function automatic void check_active_set(longint m);
    longint w = m + 1 - stream_start;
    logic [TAP_W*BEQ_MAX_TAPS-1:0] seen_taps = '0;
    logic [TAP_W*BEQ_MAX_TAPS-1:0] expected_taps = '0;
    logic [LEVEL_W-1:0] expected_level;
    logic [H1_W-1:0] expected_h1;
    if (w < 0 || w > u_case.last_edge()) return;
    while (eset_cursor + 1 < u_case.eset_word.size() && u_case.eset_word[eset_cursor + 1] <= w) begin
      eset_cursor++;
      set_changes_seen++;
    end
    for (int t = 0; t < TAPS; t++) begin
      seen_taps[TAP_W*t +: TAP_W] = u_dut.beq_coef_taps[TAP_W*t +: TAP_W];
      expected_taps[TAP_W*t +: TAP_W] = TAP_W'(u_case.eset_tap(eset_cursor, t));
    end
    expected_level = LEVEL_W'(u_case.eset_level(eset_cursor));
    expected_h1 = H1_W'(u_case.eset_h1(eset_cursor));
    checks++;
    set_checks++;
    if (seen_taps !== expected_taps || u_dut.beq_coef_level !== expected_level || u_dut.beq_coef_h1 !== expected_h1)
      mismatch($sformatf("case word %0d (edge %0d): active set %s, expected %s (eset of word %0d)", w, m + 1,
                         set_text(seen_taps, u_dut.beq_coef_level, u_dut.beq_coef_h1),
                         set_text(expected_taps, expected_level, expected_h1), u_case.eset_word[eset_cursor]));
  endfunction

  function automatic void check_irq(longint m);
    longint e = m - stream_start;
    if (e < 0 || e > u_case.last_edge()) return;
    while (irq_cursor + 1 < u_case.irq_edge.size() && u_case.irq_edge[irq_cursor + 1] <= e) irq_cursor++;
    checks++;
    irq_checks++;
    if (irq === 1'b1) irq_high_edges++;
    if (irq !== u_case.irq_value[irq_cursor])
      mismatch($sformatf("case edge %0d: irq %b, expected %b (irq line of edge %0d)", e, irq, u_case.irq_value[irq_cursor],
                         u_case.irq_edge[irq_cursor]));
  endfunction

  // RESET

  function automatic void clear_prediction();
    stream_word.delete();
    stream_valid.delete();
    mode_write_edge.delete();
    mode_write_value.delete();
    mode_register = MODE_RESET;
    mode_in_use = MODE_RESET;
    switch_busy_until = -1;
    switch_edge.delete();
    switch_to_mlsd.delete();
    drop_event_edge.delete();
    drop_clear_edge = -1;
    ctrl_write_edge.delete();
    ctrl_write_thr.delete();
    switches_to_mlsd = 0;
    switches_to_dfe = 0;
  endfunction

  // Asserts the reset in the low clock phase.
  task automatic reset_assert();
    if (rx_clk !== 1'b0) @(negedge rx_clk);
    #(PERIOD * 0.1);
    rx_rst_n = 1'b0;
    in_reset = 1;
    adapt_checking = 0;
    reset_first_edge = 64'h7FFF_FFFF_FFFF_FFFF;
    clear_prediction();
    #1;
    check(dfe_valid === 1'b0 && pcs_valid === 1'b0 && pready === 1'b0 && irq === 1'b0,
          $sformatf("at the reset assertion: dfe_valid %b pcs_valid %b PREADY %b irq %b, expected 0", dfe_valid, pcs_valid,
                    pready, irq));
  endtask

  // Releases the reset in the low phase and returns in the low phase after
  // the first rising edge (R1). The block leaves reset at R1 + 1, and the
  // first word or APB access can complete at R1 + 2.
  task automatic reset_release();
    if (rx_clk !== 1'b0) @(negedge rx_clk);
    #(PERIOD * 0.2);
    rx_rst_n = 1'b1;
    reset_first_edge = edge_count + 1;
    @(negedge rx_clk);
  endtask

  task automatic reset_block(input int low_cycles);
    reset_assert();
    cycles(low_cycles);
    reset_release();
    cycles(2);
  endtask

  // REGISTER ACCESS

  // Records the writes that the prediction follows.
  task automatic note_write(input logic [11:0] address, input logic [31:0] data, input bit error, input longint at);
    if (error) return;
    case (address)
      BEQ_REG_MODE: if (MLSD != 0 || !data[0]) begin
        mode_write_edge.push_back(at);
        mode_write_value.push_back(data[0]);
      end
      BEQ_REG_CTRL: begin
        ctrl_write_edge.push_back(at);
        ctrl_write_thr.push_back(data[BEQ_CTRL_THR_EN]);
      end
      BEQ_REG_DROP_COUNT: drop_clear_edge = at;
      default: ;
    endcase
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    u_apb.write(address, data);
    note_write(address, data, 1'b0, u_apb.done_edge);
  endtask

  task automatic reg_write_raw(input logic [11:0] address, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    u_apb.transfer(1'b1, address, data, unused, error);
    note_write(address, data, error, u_apb.done_edge);
  endtask

  // A write whose access phase completes exactly at edge n.
  task automatic reg_write_at(input longint n, input logic [11:0] address, input logic [31:0] data);
    wait_edge(n - 2);
    reg_write(address, data);
    check(u_apb.done_edge == n, $sformatf("write 0x%03h completed at edge %0d, scheduled for %0d", address, u_apb.done_edge, n));
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    u_apb.read(address, data);
  endtask

  function automatic logic [11:0] tap_address(int tap);
    return BEQ_REG_TAP0 + 12'(4 * tap);
  endfunction

  // Register words of the coefficient formats: taps of 10 bits and h1 of 8,
  // sign-extended, and L of 10 bits, unsigned.
  function automatic logic [31:0] tap_word(int value);
    return 32'(signed'(10'(value)));
  endfunction

  function automatic logic [31:0] h1_word(int value);
    return 32'(signed'(8'(value)));
  endfunction

  function automatic logic [31:0] level_word(int value);
    return 32'(unsigned'(10'(value)));
  endfunction

  // Reads the active set and compares it with one set of the case.
  task automatic expect_active_set(input int set);
    for (int t = 0; t < TAPS; t++) u_apb.expect_read(tap_address(t), tap_word(u_case.set_tap(set, t)));
    u_apb.expect_read(BEQ_REG_LEVEL, level_word(u_case.set_level(set)));
    u_apb.expect_read(BEQ_REG_H1, h1_word(u_case.set_h1(set)));
  endtask

  // Waits until no switch is in progress and checks STATUS.
  task automatic settle_mode();
    logic [31:0] status;
    while (edge_count <= switch_busy_until + 2 || mode_write_edge.size() > 0) @(negedge rx_clk);
    reg_read(BEQ_REG_STATUS, status);
    check(status[1:0] == {1'b0, mode_in_use}, $sformatf("STATUS 0x%08h when settled, expected mode in use %0d, no switch",
                                                        status, mode_in_use));
  endtask

  task automatic check_status();
    logic [31:0] status;
    logic [1:0]  expected;
    reg_read(BEQ_REG_STATUS, status);
    expected = expected_status(u_apb.done_edge - 1);
    check(status == {30'd0, expected}, $sformatf("STATUS 0x%08h at edge %0d, expected 0x%08h", status, u_apb.done_edge,
                                                 {30'd0, expected}));
  endtask

  task automatic check_drop_count();
    logic [31:0] count;
    longint      earliest;
    earliest = edge_count;
    foreach (drop_event_edge[i])
      if (drop_event_edge[i] >= earliest - 2 && drop_event_edge[i] <= earliest + 3) begin
        errors++;
        $error("bench: DROP_COUNT read while words are still being dropped");
      end
    reg_read(BEQ_REG_DROP_COUNT, count);
    check(count == 32'(expected_drop_count(u_apb.done_edge)),
          $sformatf("DROP_COUNT %0d at edge %0d, expected %0d", count, u_apb.done_edge, expected_drop_count(u_apb.done_edge)));
  endtask

  // CASE DRIVING

  string  case_name = "";
  bit     stream_abort = 0;
  int     stream_abort_word = -1;

  // Bus actions during a stream, each completing at a given edge
  localparam int ACTION_COMMIT = 0;
  localparam int ACTION_WRITE = 1;
  localparam int ACTION_DROP_CHECK = 2;
  localparam int ACTION_STATUS_SWITCH = 3;
  localparam int ACTION_WRITE_REFUSED = 4;
  localparam int ACTION_READ = 5;
  localparam int ACTION_STATUS = 6;

  longint action_edge[$];
  int     action_kind[$];
  int     action_argument[$];
  int     action_value[$];

  function automatic void clear_actions();
    action_edge.delete();
    action_kind.delete();
    action_argument.delete();
    action_value.delete();
  endfunction

  function automatic void add_action(longint at, int kind, int argument, int value);
    int position = action_edge.size();
    for (int i = 0; i < action_edge.size(); i++)
      if (action_edge[i] > at) begin
        position = i;
        break;
      end
    action_edge.insert(position, at);
    action_kind.insert(position, kind);
    action_argument.insert(position, argument);
    action_value.insert(position, value);
  endfunction

  // One process reads every case. Verilator inlines a task at each of its
  // calls, and the reader inlined at every load_case made the bench too large
  // to compile.
  string load_path = "";
  string load_problem = "";
  bit    load_busy = 0;

  initial forever begin
    wait (load_busy);
    u_case.load(load_path, load_problem);
    load_busy = 0;
  end

  task automatic load_case(input string name);
    case_name = name;
    load_path = {case_dir, "/", name, ".txt"};
    load_busy = 1;
    wait (!load_busy);
    if (load_problem != "") fail_now(load_problem);
    if (u_case.adapt)
      $display("case %s: adaptation, mode %0d, %0d APB accesses, %0d freeze changes, %0d expected sets, %0d irq lines",
               name, u_case.mode, u_case.apb_edge.size(), u_case.freeze_word.size(), u_case.eset_word.size(),
               u_case.irq_edge.size());
    $display("case %s: %0d words (%0d valid), %0d sets, code %0d, h1 %0d/128", name, u_case.words(),
             u_case.valid_words(), u_case.sets(), u_case.code, u_case.set_h1(0));
  endtask

  // Writes the coefficients of a set that differ from the previous set, or
  // all of them for the first set.
  task automatic write_shadow(input int set);
    for (int t = 0; t < TAPS; t++)
      if (set == 0 || u_case.set_tap(set, t) != u_case.set_tap(set - 1, t))
        reg_write(tap_address(t), tap_word(u_case.set_tap(set, t)));
    if (set == 0 || u_case.set_level(set) != u_case.set_level(set - 1))
      reg_write(BEQ_REG_LEVEL, level_word(u_case.set_level(set)));
    if (set == 0 || u_case.set_h1(set) != u_case.set_h1(set - 1))
      reg_write(BEQ_REG_H1, h1_word(u_case.set_h1(set)));
  endtask

  // Brings the block out of reset into the wanted mode with the first set
  // of the loaded case active and the threshold code applied.
  task automatic prepare_case(input bit mlsd_mode);
    if (mlsd_mode && MLSD == 0) fail_now("MLSD mode asked of a build without the MLSD");
    if (mlsd_mode && !u_case.check_mlsd) fail_now("MLSD mode asked of a case without MLSD decisions");
    reset_block(4);
    adapt_freeze = 1'b0;
    dac_code = 7'(u_case.code);
    if (mlsd_mode != MODE_RESET) reg_write(BEQ_REG_MODE, {31'd0, mlsd_mode});
    write_shadow(0);
    reg_write(BEQ_REG_COMMIT, 32'd1);
    expect_active_set(0);
    settle_mode();
    action_edge.delete();
    action_kind.delete();
    action_argument.delete();
    action_value.delete();
  endtask

  task automatic drive_words();
    int freeze_next = 0;
    for (int i = 0; i < u_case.words(); i++) begin
      wait_edge(stream_start + i - 1);
      if (stream_abort || i == stream_abort_word) begin
        stream_abort = 1;
        break;
      end
      adc_data = u_case.adc[i];
      adc_valid = u_case.valid[i];
      while (freeze_next < u_case.freeze_word.size() && u_case.freeze_word[freeze_next] <= i) begin
        adapt_freeze = u_case.freeze_value[freeze_next];
        freeze_next++;
      end
      stream_word[stream_start + i] = i;
      stream_valid[stream_start + i] = u_case.valid[i];
      if (u_case.valid[i] && first_valid_sample < 0) first_valid_sample = stream_start + i;
    end
    @(negedge rx_clk);
    adc_data = '0;
    adc_valid = 1'b0;
  endtask

  // Waits for edge n unless the stream is cut first.
  task automatic wait_edge_in_stream(input longint n);
    while (!stream_abort && (edge_count < n || rx_clk !== 1'b0)) @(negedge rx_clk);
  endtask

  // Commits every later set so that its first word is sampled at the edge
  // after the COMMIT access, adds the case's own accesses, and runs them
  // with the test's actions in time order.
  task automatic run_actions();
    for (int s = 1; s < u_case.sets(); s++)
      add_action(stream_start + u_case.set_word[s] - 1, ACTION_COMMIT, s, 0);
    foreach (u_case.apb_edge[i])
      add_action(stream_start + u_case.apb_edge[i], u_case.apb_write[i] ? ACTION_WRITE : ACTION_READ,
                 int'(u_case.apb_addr[i]), int'(u_case.apb_data[i]));
    while (action_edge.size() > 0 && !stream_abort) begin
      longint at = action_edge.pop_front();
      int     kind = action_kind.pop_front();
      int     argument = action_argument.pop_front();
      int     value = action_value.pop_front();
      if (kind == ACTION_COMMIT) write_shadow(argument);
      if (edge_count > at - 2) begin
        errors++;
        $error("bench: action %0d for edge %0d cannot start in time (now %0d)", kind, at, edge_count);
      end
      wait_edge_in_stream(at - 2);
      if (stream_abort) break;
      case (kind)
        ACTION_COMMIT: reg_write_at(at, BEQ_REG_COMMIT, 32'd1);
        ACTION_WRITE: reg_write_at(at, 12'(argument), 32'(value));
        ACTION_WRITE_REFUSED: begin
          bit error;
          reg_write_raw(12'(argument), 32'(value), error);
          check(error == 1'b1 && u_apb.done_edge == at,
                $sformatf("write 0x%03h = 0x%0h at edge %0d gave PSLVERR %0d, expected a refusal at edge %0d", argument,
                          value, u_apb.done_edge, error, at));
        end
        ACTION_READ: begin
          logic [31:0] data;
          bit          error;
          u_apb.transfer(1'b0, 12'(argument), 32'h0, data, error);
          read_value[at - stream_start] = data;
          check(u_apb.done_edge == at && !error,
                $sformatf("read 0x%03h completed at edge %0d with PSLVERR %0d, scheduled for %0d", argument,
                          u_apb.done_edge, error, at));
          check(data === 32'(value), $sformatf("case edge %0d: read 0x%03h = 0x%08h, expected 0x%08h", at - stream_start,
                                               argument, data, 32'(value)));
        end
        ACTION_DROP_CHECK: check_drop_count();
        ACTION_STATUS: check_status();
        ACTION_STATUS_SWITCH: begin
          logic [31:0] status;
          reg_read(BEQ_REG_STATUS, status);
          check(status[1] == 1'b1, $sformatf("STATUS 0x%08h at edge %0d, expected a switch in progress", status, at));
        end
        default: ;
      endcase
    end
    clear_actions();
  endtask

  // Drives the loaded case from stream word 0 at edge start and waits until
  // every output of it has been checked.
  task automatic run_stream(input longint start);
    longint last;
    stream_start = start;
    stream_abort = 0;
    eset_cursor = 0;
    irq_cursor = 0;
    set_changes_seen = 0;
    set_checks = 0;
    irq_checks = 0;
    irq_high_edges = 0;
    read_value.delete();
    last = u_case.words() + LAT_DATA_MLSD + SWITCH_TO_MLSD_LAST + 4;
    if (u_case.last_edge() + 2 > last) last = u_case.last_edge() + 2;
    if (!fixed_watchdog) max_cycles = start + last + 4000;
    adapt_checking = u_case.adapt;
    fork
      drive_words();
      run_actions();
    join
    if (!stream_abort) wait_edge(stream_start + last);
    adapt_checking = 0;
  endtask

  task automatic report_stream(input bit mlsd_mode);
    $display("words checked: DFE port %0d, data port %0d (%0d MLSD, %0d DFE)", dfe_words, pcs_words, pcs_mlsd_words,
             pcs_dfe_words);
    if (first_valid_sample >= 0 && first_dfe_valid >= 0)
      $display("latency measured: DFE port %0d", first_dfe_valid - first_valid_sample);
    if (first_valid_sample >= 0 && first_pcs_valid >= 0)
      $display("latency measured: data port %0d (%s mode)", first_pcs_valid - first_valid_sample, mlsd_mode ? "MLSD" : "DFE");
    $display("symbol errors: DFE port %0d of %0d (model %0d), MLSD data port %0d of %0d (model %0d)",
             dfe_port_symbol_errors, dfe_symbols, dfe_model_symbol_errors, mlsd_port_symbol_errors, mlsd_symbols,
             mlsd_model_symbol_errors);
    check(dfe_words == u_case.valid_words() || stream_abort,
          $sformatf("DFE port gave %0d valid words of %0d", dfe_words, u_case.valid_words()));
  endtask

  // One case from reset in one mode.
  task automatic agree(input string name, input bit mlsd_mode);
    load_case(name);
    if (u_case.mode >= 0) mlsd_mode = u_case.mode[0];
    prepare_case(mlsd_mode);
    clear_counts();
    run_stream(edge_count + 3);
    report_stream(mlsd_mode);
    check(pcs_words == u_case.valid_words(), $sformatf("data port gave %0d valid words of %0d", pcs_words,
                                                       u_case.valid_words()));
  endtask

  // ADAPTATION CASES

  task automatic report_adaptation();
    $display("adaptation %s: %0d active sets checked, %0d set changes, %0d irq levels checked (%0d high), %0d reads",
             case_name, set_checks, set_changes_seen, irq_checks, irq_high_edges, read_value.size());
    if (!stream_abort) begin
      check(set_checks == u_case.last_edge() + 1,
            $sformatf("active set checked at %0d edges of %0d", set_checks, u_case.last_edge() + 1));
      check(irq_checks == u_case.last_edge() + 1,
            $sformatf("irq checked at %0d edges of %0d", irq_checks, u_case.last_edge() + 1));
    end
  endtask

  // Convergence measure of the case: MSE per sample against the MMSE.
  task automatic check_target();
    real per_sample;
    real ratio_db;
    if (!read_value.exists(u_case.target_edge)) begin
      check(1'b0, $sformatf("target adaptation %s: MSE not read at case edge %0d", case_name, u_case.target_edge));
      return;
    end
    // MSE sums squares of quarter y LSBs, hence the 16
    per_sample = real'(read_value[u_case.target_edge])
                 / (16.0 * real'(longint'(1) << u_case.target_log2) * real'(LANES / 16));
    ratio_db = (per_sample > 0.0) ? 10.0 * $log10(per_sample / u_case.mmse) : -999.0;
    $display("target adaptation %s: MSE %0d over 2^%0d words, %.4f per sample, MMSE %.4f, %.3f dB", case_name,
             read_value[u_case.target_edge], u_case.target_log2, per_sample, u_case.mmse, ratio_db);
    check(ratio_db <= 1.0, $sformatf("target adaptation %s: MSE %.3f dB above the MMSE, over 1 dB", case_name, ratio_db));
  endtask

  // One adaptation case from reset in the case's own mode.
  task automatic adapt(input string name);
    load_case(name);
    if (!u_case.adapt) fail_now($sformatf("case %s is not an adaptation case", name));
    check_coef_nets();
    prepare_case(u_case.mode[0]);
    clear_counts();
    run_stream(edge_count + 3);
    report_stream(u_case.mode[0]);
    report_adaptation();
    check(pcs_words == u_case.valid_words() - drop_event_edge.size(),
          $sformatf("data port gave %0d valid words, expected %0d less %0d dropped", pcs_words, u_case.valid_words(),
                    drop_event_edge.size()));
    if (u_case.target_log2 >= 0) check_target();
  endtask

  task automatic check_coef_nets();
    check($bits(u_dut.beq_coef_taps) == TAP_W * TAPS && $bits(u_dut.beq_coef_level) == LEVEL_W
          && $bits(u_dut.beq_coef_h1) == H1_W,
          $sformatf("coefficient nets of %0d, %0d and %0d bits, expected %0d, %0d and %0d", $bits(u_dut.beq_coef_taps),
                    $bits(u_dut.beq_coef_level), $bits(u_dut.beq_coef_h1), TAP_W * TAPS, LEVEL_W, H1_W));
  endtask

  // TESTS

  `include "beq_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CASES=%s", case_dir));
    verbose = $test$plusargs("VERBOSE");
    void'($value$plusargs("REPORT_LIMIT=%d", report_limit));
    u_apb.verbose = verbose;
    max_cycles = 20000;
    fixed_watchdog = $value$plusargs("MAX_CYCLES=%d", max_cycles);
    #10;
    rx_rst_n = 1'b0;
    in_reset = 1;
    reset_first_edge = 64'h7FFF_FFFF_FFFF_FFFF;
    // From a random start the synchronizer output can already be 0, and then
    // the simulator clears the registers at the first clock edge, not at once.
    @(posedge rx_clk);
    #1;
    check(dfe_valid === 1'b0 && pcs_valid === 1'b0 && pready === 1'b0,
          $sformatf("after the first edge in reset: dfe_valid %b pcs_valid %b PREADY %b, expected 0", dfe_valid,
                    pcs_valid, pready));
    cycles(2);
    reset_release();
    cycles(2);
    run_test(test_name);
    finish_test();
  end

endmodule
