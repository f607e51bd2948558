`timescale 1ps / 1fs

`ifndef BLT_AFE
`define BLT_AFE blt_afe_model
`endif

module tb #(
  parameter int BG_MONITOR = 1,
  parameter int CM2_SEARCH = 1
);

  localparam int AFE_LATENCY = 1;          // front-end register stages
  localparam bit PARTNER_CAUSALITY = 1;    // partner checks request causality after reset
  localparam int LOCK_POLL_CYCLES = 20;
  localparam int STATE_POLL_CYCLES = 10;

  string test_name = "hs_case";
  logic  pcs_fault_force = 1'b0;
  bit    fault_follows_partner = 0;
  wire   pcs_link_fault;

  `include "blt_bench.svh"

  assign pcs_link_fault = pcs_fault_force || (fault_follows_partner && u_partner.tx_mode != u_partner.PM_MISSION);

  // Reference responder for the random stress: only its functions are used.
  blt_partner u_shadow (
    .tx_clk  (1'b0),
    .tx_rst_n(1'b1),
    .tx_sym  (),
    .rx_clk  (1'b0),
    .rx_rst_n(1'b1),
    .rx_sym  ('0),
    .coef    ()
  );

  bit verbose = 0;

  initial begin
    verbose = $test$plusargs("VERBOSE");
    u_partner.verbose = verbose;
    u_apb.verbose = verbose;
  end

  // DRIVER SCOREBOARD

  // Every value the driver takes must be one the responder has reported
  // through LOCAL_COEF or a partner request could produce from the last one.
  logic [27:0] drv_allowed [$];
  int unsigned drv_loads = 0;
  bit          drv_check_on = 0;
  wire  [27:0] drv_bus = {drv_cp1, drv_c0, drv_cm1, drv_cm2};

  always @(posedge tx_clk) begin
    if (tx_rst_n && drv_load) begin
      drv_loads++;
      if (verbose) $display("%t driver load %h", $realtime, drv_bus);
      if (drv_check_on) begin
        bit found;
        found = 0;
        foreach (drv_allowed[i]) if (drv_allowed[i] == drv_bus) found = 1;
        if (!found) begin
          errors++;
          $error("driver took unrequested value %h", drv_bus);
        end
      end
    end
  end

  function automatic logic [27:0] coef_bus(int cm2, int cm1, int c0, int cp1);
    return {7'(cp1), 7'(c0), 7'(cm1), 7'(cm2)};
  endfunction

  // LOCAL_COEF uses the preset register packing, one byte per tap.
  function automatic logic [31:0] coef_reg(int cm2, int cm1, int c0, int cp1);
    return {1'b0, 7'(cp1), 1'b0, 7'(c0), 1'b0, 7'(cm1), 1'b0, 7'(cm2)};
  endfunction

  function automatic int tap_value(logic [27:0] bus, int t);
    return int'($signed(bus[7*t +: 7]));
  endfunction

  // ERROR ACCOUNTING

  function automatic int total_errors();
    return bench_errors();
  endfunction

  function automatic void show_summary();
    $display("serializer: %0d frames (%0d from the PRBS seed), %0d PCS words; driver loads %0d; cycles %0d",
             u_txmon.frames, u_txmon.seed_frames, u_txmon.pcs_words, drv_loads, cycle);
  endfunction

  task automatic watchdog_report();
    $display("serializer: %0d frames (%0d from the PRBS seed), %0d PCS words; driver loads %0d",
             u_txmon.frames, u_txmon.seed_frames, u_txmon.pcs_words, drv_loads);
  endtask

  // RESET SEQUENCES

  // Asserts the receive reset between clock edges and releases it so that an
  // APB access has its setup phase in the first cycle out of reset.
  task automatic rx_reset_pulse(input int length, input bit access_after);
    #(RX_PERIOD * 0.3);
    rx_rst_n = 1'b0;
    if (verbose) $display("%t receive reset asserted", $realtime);
    rx_cycles(length);
    #(RX_PERIOD * 0.4);
    rx_rst_n = 1'b1;
    if (access_after) begin
      logic [31:0] data;
      bit          error;
      @(posedge rx_clk);
      u_apb.transfer(1'b0, REG_ID, '0, data, error);
      check(data == BLT_ID_VALUE && !error, $sformatf("first access after receive reset read %h error %0d", data, error));
    end
  endtask

  longint last_tx_reset = -100000;

  task automatic tx_reset_pulse(input int length);
    @(posedge tx_clk);
    #(tx_period * 0.3);
    tx_rst_n = 1'b0;
    last_tx_reset = cycle;
    if (verbose) $display("%t transmit reset asserted", $realtime);
    tx_cycles(length);
    #(tx_period * 0.4);
    tx_rst_n = 1'b1;
    last_tx_reset = cycle;
    if (verbose) $display("%t transmit reset released", $realtime);
  endtask

  // REGISTER ACCESS

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    u_apb.read(address, data);
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    u_apb.write(address, data);
  endtask

  task automatic dut_state(output int state, output int cause, output int restarts, output bit locked);
    logic [31:0] status;
    u_apb.read(REG_STATUS, status);
    state = status[2:0];
    cause = status[6:4];
    locked = status[8];
    restarts = status[23:16];
  endtask

  // One software request through SW_REQ; returns the SW_RESULT code.
  task automatic sw_request(input int command, input int tap, input int index, output int result);
    logic [31:0] data;
    bit          error;
    longint      start;
    u_apb.transfer(1'b1, REG_SW_REQ, (32'd1 << 31) | 32'(index << 4) | 32'(command << 2) | 32'(tap),
                   data, error);
    if (error) begin
      result = RES_REFUSED;
      return;
    end
    start = cycle;
    forever begin
      rx_cycles(12);
      u_apb.read(REG_SW_RESULT, data);
      if (!data[8]) break;
      if (cycle - start > 200000) begin
        check(0, "software request never finished");
        break;
      end
    end
    result = data[2:0];
  endtask

  task automatic expect_local(input logic [27:0] coefficients, input bit valid, input logic [7:0] statuses);
    logic [31:0] data;
    u_apb.read(REG_LOCAL_COEF, data);
    check(data == (valid ? coef_reg(tap_value(coefficients, 0), tap_value(coefficients, 1),
                                    tap_value(coefficients, 2), tap_value(coefficients, 3)) : 32'h0),
          $sformatf("LOCAL_COEF %h, expected %h valid %0d", data, coefficients, valid));
    u_apb.read(REG_LOCAL_STS, data);
    check(data[8:0] == {valid, statuses}, $sformatf("LOCAL_STS %h, expected %h", data[8:0], {valid, statuses}));
  endtask

  // TESTS

  `include "blt_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    max_cycles = default_cycles(test_name);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    run_test(test_name);
    finish_test();
  end

  initial watchdog();

endmodule
