`timescale 1ps / 1fs

`ifndef BLT_AFE
`define BLT_AFE blt_afe_model
`endif

module tb #(
  parameter int BG_MONITOR = 1,
  parameter int CM2_SEARCH = 1
);

  `include "blt_frame.vh"
  `include "blt_fields.vh"
  `include "blt_regs.vh"
  `include "blt_states.vh"

  localparam realtime RX_PERIOD = 2108.0;
  localparam int      AFE_LATENCY = 1;        // front-end register stages

  // CLOCKS

  logic    rx_clk = 1'b0;
  logic    tx_clk = 1'b0;
  int      tx_ppm = 0;
  realtime tx_period = RX_PERIOD;

  initial forever #(RX_PERIOD / 2.0) rx_clk = ~rx_clk;

  initial begin
    realtime phase;
    void'($value$plusargs("TX_PPM=%d", tx_ppm));
    if (tx_ppm < -200 || tx_ppm > 200) $error("TX_PPM %0d outside -200 to 200", tx_ppm);
    tx_period = RX_PERIOD * (1.0 + tx_ppm / 1.0e6);
    phase = $urandom_range(0, 2107) + $urandom_range(0, 999) / 1000.0;
    #(phase);
    forever #(tx_period / 2.0) tx_clk = ~tx_clk;
  end

  // RESETS AND STATIC INPUTS

  logic rx_rst_n = 1'b1;
  logic tx_rst_n = 1'b1;
  logic partner_rst_n = 1'b1;
  logic test_en = 1'b0;
  logic afe_cdr_lock = 1'b0;
  logic pcs_fault_force = 1'b0;
  bit   fault_follows_partner = 0;

  // DUT

  wire [223:0] afe_dec;
  wire [111:0] afe_err;
  wire [6:0]   afe_dac_code;
  wire         psel;
  wire         penable;
  wire         pwrite;
  wire [11:0]  paddr;
  wire [31:0]  pwdata;
  wire [31:0]  prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire         rx_mission;
  logic [223:0] pcs_tx_sym = '0;
  wire [223:0] ser_tx_sym;
  wire [6:0]   drv_cm2;
  wire [6:0]   drv_cm1;
  wire [6:0]   drv_c0;
  wire [6:0]   drv_cp1;
  wire         drv_load;
  wire         tx_mission;
  wire [223:0] partner_sym;
  wire [27:0]  partner_coef;
  wire         pcs_link_fault;

  assign pcs_link_fault = pcs_fault_force || (fault_follows_partner && u_partner.tx_mode != u_partner.PM_MISSION);

  blt_top #(
    .BG_MONITOR(BG_MONITOR),
    .CM2_SEARCH(CM2_SEARCH)
  ) u_dut (
    .rx_clk        (rx_clk),
    .rx_rst_n      (rx_rst_n),
    .tx_clk        (tx_clk),
    .tx_rst_n      (tx_rst_n),
    .test_en       (test_en),
    .afe_dec       (afe_dec),
    .afe_err       (afe_err),
    .afe_cdr_lock  (afe_cdr_lock),
    .pcs_link_fault(pcs_link_fault),
    .afe_dac_code  (afe_dac_code),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .rx_mission    (rx_mission),
    .pcs_tx_sym    (pcs_tx_sym),
    .ser_tx_sym    (ser_tx_sym),
    .drv_cm2       (drv_cm2),
    .drv_cm1       (drv_cm1),
    .drv_c0        (drv_c0),
    .drv_cp1       (drv_cp1),
    .drv_load      (drv_load),
    .tx_mission    (tx_mission)
  );

  // LINK PARTNER AND CHANNEL

  // The partner's transmitter runs on rx_clk because our CDR recovers its
  // clock, and its receiver samples our serializer on tx_clk.
  blt_partner u_partner (
    .tx_clk  (rx_clk),
    .tx_rst_n(partner_rst_n),
    .tx_sym  (partner_sym),
    .rx_clk  (tx_clk),
    .rx_rst_n(partner_rst_n),
    .rx_sym  (ser_tx_sym),
    .coef    (partner_coef)
  );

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

  `BLT_AFE u_afe (
    .clk     (rx_clk),
    .rst_n   (partner_rst_n),
    .tx_sym  (partner_sym),
    .coef    (partner_coef),
    .dac_code(afe_dac_code),
    .dec     (afe_dec),
    .err     (afe_err)
  );

  // APB MASTER

  blt_apb_bfm u_apb (
    .pclk   (rx_clk),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
  );

  // PCS SOURCE

  logic [31:0] pcs_count = '0;

  function automatic logic [223:0] pcs_word(logic [31:0] count);
    logic [223:0] word;
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] phase;
      phase = 2'(count + 32'(l));
      word[2*l +: 2] = {phase[1], count[l % 32]};
    end
    return word;
  endfunction

  always @(posedge tx_clk) begin
    pcs_count  <= pcs_count + 32'd1;
    pcs_tx_sym <= pcs_word(pcs_count + 32'd1);
  end

  // SERIALIZER MONITOR

  blt_tx_monitor u_txmon (
    .tx_clk    (tx_clk),
    .tx_rst_n  (tx_rst_n),
    .ser_tx_sym(ser_tx_sym),
    .pcs_count (pcs_count),
    .tx_mission(tx_mission)
  );

  int errors = 0;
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

  string test_name = "hs_case";
  longint max_cycles = 0;
  longint cycle = 0;

  always @(posedge rx_clk) cycle++;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic int total_errors();
    return errors + u_apb.errors + u_txmon.errors + u_dut.u_top_checker.failures + u_partner.causality_errors;
  endfunction

  task automatic finish_test();
    int total;
    total = total_errors();
    $display("serializer: %0d frames (%0d from the PRBS seed), %0d PCS words; driver loads %0d; cycles %0d",
             u_txmon.frames, u_txmon.seed_frames, u_txmon.pcs_words, drv_loads, cycle);
    if (total == 0) $display("TEST %s PASSED", test_name);
    else begin
      $error("%0d errors", total);
      $display("TEST %s FAILED (%0d errors)", test_name, total);
    end
    $finish;
  endtask

  // RESET SEQUENCES

  task automatic rx_cycles(input int count);
    repeat (count) @(posedge rx_clk);
  endtask

  task automatic tx_cycles(input int count);
    repeat (count) @(posedge tx_clk);
  endtask

  // The resets start high and fall after time 0, so that every asynchronous
  // reset sees an edge.
  task automatic power_on();
    #10;
    rx_rst_n = 1'b0;
    tx_rst_n = 1'b0;
    partner_rst_n = 1'b0;
    rx_cycles(6);
    partner_rst_n = 1'b1;
    rx_cycles(4);
    #($urandom_range(0, 2000));
    rx_rst_n = 1'b1;
    #($urandom_range(0, 2000));
    tx_rst_n = 1'b1;
    afe_cdr_lock = 1'b1;
    u_partner.check_causality = 1;
    rx_cycles(4);
  endtask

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

  task automatic wait_dut_lock(input int timeout_cycles);
    int  state;
    int  cause;
    int  restarts;
    bit  locked;
    longint start;
    start = cycle;
    forever begin
      dut_state(state, cause, restarts, locked);
      if (locked) break;
      if (cycle - start > timeout_cycles) begin
        check(0, "receive lock not reached");
        break;
      end
      rx_cycles(20);
    end
  endtask

  task automatic wait_dut_state(input int wanted, input int timeout_cycles);
    int  state;
    int  cause;
    int  restarts;
    bit  locked;
    longint start;
    start = cycle;
    forever begin
      dut_state(state, cause, restarts, locked);
      if (state == wanted) break;
      if (cycle - start > timeout_cycles) begin
        check(0, $sformatf("supervisor state %0d not reached, still %0d", wanted, state));
        break;
      end
      rx_cycles(10);
    end
  endtask

  task automatic wait_partner_lock(input int timeout_cycles);
    longint start;
    start = cycle;
    while (!u_partner.rx_locked) begin
      if (cycle - start > timeout_cycles) begin
        check(0, "partner receiver never locked");
        break;
      end
      rx_cycles(12);
    end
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

  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    $error("watchdog: %0d cycles without an end", max_cycles);
    $display("serializer: %0d frames (%0d from the PRBS seed), %0d PCS words; driver loads %0d",
             u_txmon.frames, u_txmon.seed_frames, u_txmon.pcs_words, drv_loads);
    $display("TEST %s FAILED (%0d errors)", test_name, total_errors() + 1);
    $finish;
  end

endmodule
