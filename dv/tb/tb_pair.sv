`timescale 1ps / 1fs

module tb_pair #(
  parameter int BG_MONITOR = 1,
  parameter int CM2_SEARCH = 1
);

  `include "blt_frame.vh"
  `include "blt_fields.vh"
  `include "blt_regs.vh"
  `include "blt_states.vh"

  localparam realtime PERIOD = 2108.0;

  string test_name = "";

  // CLOCKS

  // Side A receives on clk_a and transmits on clk_b, which side B's CDR
  // recovers, and the other way round. +PPM sets clk_b against clk_a.
  logic    clk_a = 1'b0;
  logic    clk_b = 1'b0;
  int      ppm = 0;
  realtime period_b = PERIOD;

  initial forever #(PERIOD / 2.0) clk_a = ~clk_a;

  initial begin
    realtime phase;
    void'($value$plusargs("PPM=%d", ppm));
    if (ppm < -200 || ppm > 200) $error("PPM %0d outside -200 to 200", ppm);
    period_b = PERIOD * (1.0 + ppm / 1.0e6);
    phase = $urandom_range(0, 2107) + $urandom_range(0, 999) / 1000.0;
    #(phase);
    forever #(period_b / 2.0) clk_b = ~clk_b;
  end

  // RESETS

  logic rx_rst_n_a = 1'b1;
  logic tx_rst_n_a = 1'b1;
  logic rx_rst_n_b = 1'b1;
  logic tx_rst_n_b = 1'b1;
  logic channel_rst_n = 1'b1;
  logic cdr_lock = 1'b0;

  // SIDES AND CHANNELS

  wire [223:0] dec_a;
  wire [111:0] err_a;
  wire [6:0]   dac_a;
  wire [223:0] sym_a;
  wire [27:0]  coef_a;
  wire         rx_mission_a;
  wire         tx_mission_a;
  wire [223:0] dec_b;
  wire [111:0] err_b;
  wire [6:0]   dac_b;
  wire [223:0] sym_b;
  wire [27:0]  coef_b;
  wire         rx_mission_b;
  wire         tx_mission_b;

  blt_pair_side #(
    .BG_MONITOR(BG_MONITOR),
    .CM2_SEARCH(CM2_SEARCH)
  ) u_a (
    .rx_clk      (clk_a),
    .rx_rst_n    (rx_rst_n_a),
    .tx_clk      (clk_b),
    .tx_rst_n    (tx_rst_n_a),
    .afe_cdr_lock(cdr_lock),
    .afe_dec     (dec_a),
    .afe_err     (err_a),
    .afe_dac_code(dac_a),
    .ser_tx_sym  (sym_a),
    .drv_coef    (coef_a),
    .rx_mission  (rx_mission_a),
    .tx_mission  (tx_mission_a)
  );

  blt_pair_side #(
    .BG_MONITOR(BG_MONITOR),
    .CM2_SEARCH(CM2_SEARCH)
  ) u_b (
    .rx_clk      (clk_b),
    .rx_rst_n    (rx_rst_n_b),
    .tx_clk      (clk_a),
    .tx_rst_n    (tx_rst_n_b),
    .afe_cdr_lock(cdr_lock),
    .afe_dec     (dec_b),
    .afe_err     (err_b),
    .afe_dac_code(dac_b),
    .ser_tx_sym  (sym_b),
    .drv_coef    (coef_b),
    .rx_mission  (rx_mission_b),
    .tx_mission  (tx_mission_b)
  );

  // A's transmitter through its channel into B's receiver
  blt_afe_model u_afe_ab (
    .clk     (clk_b),
    .rst_n   (channel_rst_n),
    .tx_sym  (sym_a),
    .coef    (coef_a),
    .dac_code(dac_b),
    .dec     (dec_b),
    .err     (err_b)
  );

  // B's transmitter into A's receiver
  blt_afe_model u_afe_ba (
    .clk     (clk_a),
    .rst_n   (channel_rst_n),
    .tx_sym  (sym_b),
    .coef    (coef_b),
    .dac_code(dac_a),
    .dec     (dec_a),
    .err     (err_a)
  );

  // ERROR ACCOUNTING

  int     errors = 0;
  longint cycle = 0;
  longint max_cycles = 0;

  always @(posedge clk_a) cycle++;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic int total_errors();
    return errors + u_a.errors() + u_b.errors();
  endfunction

  task automatic finish_test();
    int total;
    total = total_errors();
    $display("cycles %0d, frames A %0d B %0d, PCS words A %0d B %0d", cycle, u_a.u_txmon.frames,
             u_b.u_txmon.frames, u_a.u_txmon.pcs_words, u_b.u_txmon.pcs_words);
    if (total == 0) $display("TEST %s PASSED", test_name);
    else begin
      $error("%0d errors", total);
      $display("TEST %s FAILED (%0d errors)", test_name, total);
    end
    $finish;
  endtask

  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    $error("watchdog: %0d cycles without an end", max_cycles);
    $display("TEST %s FAILED (%0d errors)", test_name, total_errors() + 1);
    $finish;
  end

  // STEPS

  task automatic cycles(input int count);
    repeat (count) @(posedge clk_a);
  endtask

  // Resets start high and fall after time 0, so every asynchronous reset
  // sees an edge.
  task automatic power_on();
    #10;
    rx_rst_n_a = 1'b0;
    tx_rst_n_a = 1'b0;
    rx_rst_n_b = 1'b0;
    tx_rst_n_b = 1'b0;
    channel_rst_n = 1'b0;
    cycles(6);
    channel_rst_n = 1'b1;
    cycles(4);
    #($urandom_range(0, 2000));
    rx_rst_n_a = 1'b1;
    #($urandom_range(0, 2000));
    tx_rst_n_b = 1'b1;
    #($urandom_range(0, 2000));
    rx_rst_n_b = 1'b1;
    #($urandom_range(0, 2000));
    tx_rst_n_a = 1'b1;
    cdr_lock = 1'b1;
    cycles(4);
  endtask

  task automatic write_side(input int side, input logic [11:0] address, input logic [31:0] data);
    if (side == 0) u_a.u_apb.write(address, data);
    else u_b.u_apb.write(address, data);
  endtask

  task automatic read_side(input int side, input logic [11:0] address, output logic [31:0] data);
    if (side == 0) u_a.u_apb.read(address, data);
    else u_b.u_apb.read(address, data);
  endtask

  function automatic int tap_of(logic [27:0] bus, int t);
    return int'($signed(bus[7*t +: 7]));
  endfunction

  // TESTS

  `include "pair_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    max_cycles = pair_cycles(test_name);
    if (max_cycles == 0) max_cycles = 100000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    run_pair_test(test_name);
    finish_test();
  end

endmodule
