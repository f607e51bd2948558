`timescale 1ps / 1fs

module tb_partner_loop;

  `include "blt_frame.vh"
  `include "blt_fields.vh"
  `include "blt_states.vh"

  localparam realtime PERIOD = 2108.0;

  logic         clk_a = 0;
  logic         clk_b = 0;
  logic         rst_n = 0;
  logic [223:0] sym_ab;
  logic [223:0] sym_ba;
  logic [27:0]  coef_a;
  logic [27:0]  coef_b;
  int           errors = 0;
  int           ppm = 150;

  // CLOCKS

  initial forever #(PERIOD / 2.0) clk_a = ~clk_a;

  initial begin
    void'($value$plusargs("TX_PPM=%d", ppm));
    #(PERIOD * 0.37);
    forever #(PERIOD * (1.0 + ppm / 1.0e6) / 2.0) clk_b = ~clk_b;
  end

  // PARTNERS

  blt_partner u_a (
    .tx_clk  (clk_a),
    .tx_rst_n(rst_n),
    .tx_sym  (sym_ab),
    .rx_clk  (clk_b),
    .rx_rst_n(rst_n),
    .rx_sym  (sym_ba),
    .coef    (coef_a)
  );

  blt_partner u_b (
    .tx_clk  (clk_b),
    .tx_rst_n(rst_n),
    .tx_sym  (sym_ba),
    .rx_clk  (clk_a),
    .rx_rst_n(rst_n),
    .rx_sym  (sym_ab),
    .coef    (coef_b)
  );

  // CHECKS

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic int coef_of(logic [27:0] bus, int t);
    return int'($signed(bus[7*t +: 7]));
  endfunction

  task automatic expect_step(input int command, input int tap, input int expected,
                             input int start_value, input int end_value);
    int result;
    int unsigned applied;
    applied = u_a.resp_applied;
    check(coef_of(coef_a, tap) == start_value, $sformatf("tap %0d before %0d, saw %0d", tap, start_value, coef_of(coef_a, tap)));
    u_b.hs_request(command, tap, 0, result);
    check(result == expected, $sformatf("command %0d tap %0d result %0d, expected %0d", command, tap, result, expected));
    check(coef_of(coef_a, tap) == end_value, $sformatf("tap %0d after %0d, saw %0d", tap, end_value, coef_of(coef_a, tap)));
    check(u_a.resp_applied - applied == ((expected == RES_UPDATED) ? 1 : 0),
          $sformatf("applied %0d times", u_a.resp_applied - applied));
  endtask

  // SEQUENCE

  initial begin
    bit ok_a;
    bit ok_b;
    int result;
    int value;

    #(PERIOD * 10.3);
    rst_n = 1;
    u_a.check_causality = 1;
    u_b.check_causality = 1;
    u_a.other_capture = TRAILER_WORD;
    u_b.other_capture = TRAILER_WORD;
    u_a.reply_margin = 0;
    u_b.reply_margin = 0;

    // initial hold on both sides
    fork
      u_a.hs_init(ok_a);
      u_b.hs_init(ok_b);
    join
    check(ok_a && ok_b, "initial hold did not finish");

    // steps before a preset are refused with not updated, so they time out
    u_b.req_timeout = 6;
    u_b.req_retries = 1;
    u_b.hs_request(CMD_INC, TAP_CP1, 0, result);
    check(result == RES_FAILED, $sformatf("step before preset gave %0d", result));
    check(u_b.timeouts == 2 && u_b.retries_done == 1, "timeouts or retries miscounted");
    u_b.req_timeout = 32;
    u_b.req_retries = 3;

    // presets both ways at once, then limits
    fork
      begin
        u_b.hs_request(CMD_PRESET, 0, 3, result);
        check(result == RES_UPDATED, "preset 3 on A");
        check(coef_a == {7'(-4), 7'(30), 7'(-12), 7'(2)}, $sformatf("A preset 3 coefficients %h", coef_a));
      end
      begin
        u_a.hs_request(CMD_PRESET, 0, 1, result);
        check(result == RES_UPDATED, "preset 1 on B");
        check(coef_b == {7'(0), 7'(40), 7'(-6), 7'(0)}, $sformatf("B preset 1 coefficients %h", coef_b));
      end
    join

    // sum is 48 on A: raising magnitudes is refused
    expect_step(CMD_INC, TAP_C0, RES_MAXIMUM, 30, 30);
    expect_step(CMD_DEC, TAP_CP1, RES_MINIMUM, -4, -4);
    expect_step(CMD_DEC, TAP_C0, RES_UPDATED, 30, 29);
    expect_step(CMD_DEC, TAP_CP1, RES_UPDATED, -4, -5);
    expect_step(CMD_INC, TAP_CM2, RES_MAXIMUM, 2, 2);
    expect_step(CMD_DEC, TAP_CM2, RES_UPDATED, 2, 1);

    // per-tap limit on B, with CRC-corrupted request frames at every position
    u_a.hs_request(CMD_PRESET, 0, 0, result);
    value = 0;
    for (int position = 0; position < 6; position++) begin
      int unsigned applied;
      applied = u_b.resp_applied;
      if (position < 3) u_a.corrupt_req_mask = 32'(1) << position;
      else u_a.corrupt_hold_mask = 32'(1) << (position - 3);
      u_a.hs_request(CMD_INC, TAP_CP1, 0, result);
      u_a.corrupt_req_mask = 0;
      u_a.corrupt_hold_mask = 0;
      value++;
      check(result == RES_UPDATED, $sformatf("corrupted position %0d result %0d", position, result));
      check(u_b.resp_applied - applied == 1, $sformatf("corrupted position %0d applied %0d times", position, u_b.resp_applied - applied));
      check(coef_of(coef_b, TAP_CP1) == value, $sformatf("corrupted position %0d value %0d", position, coef_of(coef_b, TAP_CP1)));
    end
    check(u_a.tx_corrupted >= 4, $sformatf("corrupted %0d frames", u_a.tx_corrupted));
    while (value < 8) begin
      u_a.hs_request(CMD_INC, TAP_CP1, 0, result);
      check(result == RES_UPDATED, "step to the limit");
      value++;
    end
    u_a.hs_request(CMD_INC, TAP_CP1, 0, result);
    check(result == RES_MAXIMUM && coef_of(coef_b, TAP_CP1) == 8, "maximum at the per-tap limit");

    // marker at every offset of the word
    for (int lane = 0; lane < 112; lane++) begin
      int unsigned locks;
      int start_value;
      locks = u_b.rx_lock_count;
      u_a.set_offset(lane);
      wait (u_b.rx_lock_count != locks || (lane == 0 && u_b.rx_locked));
      u_b.wait_good_frames(1);
      start_value = coef_of(coef_a, TAP_CM1);
      u_b.hs_request((lane % 2) ? CMD_DEC : CMD_INC, TAP_CM1, 0, result);
      check(result == RES_UPDATED, $sformatf("offset %0d result %0d", lane, result));
      check(coef_of(coef_a, TAP_CM1) == start_value + ((lane % 2) ? -1 : 1), $sformatf("offset %0d value", lane));
      check(u_b.rx_start_lane == lane, $sformatf("offset %0d found at %0d", lane, u_b.rx_start_lane));
    end

    // silence and return
    u_a.go_silent();
    wait (!u_b.rx_locked);
    u_a.resume();
    wait (u_b.rx_locked);
    u_b.hs_request(CMD_PRESET, 0, 2, result);
    check(result == RES_UPDATED && coef_a == {7'(-2), 7'(34), 7'(-10), 7'(0)}, "preset after silence");

    errors += u_a.causality_errors + u_b.causality_errors;
    if (errors == 0) $display("TEST partner_loop PASSED");
    else $display("TEST partner_loop FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(PERIOD * 400000);
    $error("watchdog expired");
    $display("TEST partner_loop FAILED (hang)");
    $finish;
  end

endmodule
