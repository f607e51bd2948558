`timescale 1ps / 1fs

// Netlist from an unknown start: both resets, then every control output known.
module tb_xreset;

  `include "blt_fields.vh"

  localparam realtime RX_PERIOD = 2108.0;
  localparam realtime TX_PERIOD = 2108.4;  // 200 ppm slow
  localparam int RESET_CYCLES = 8;
  localparam int SETTLE_CYCLES = 6;
  localparam int HOLD_CYCLES = 40;

  logic rx_clk = 1'b0;
  logic tx_clk = 1'b0;
  logic rx_rst_n = 1'b0;
  logic tx_rst_n = 1'b0;

  wire [6:0] afe_dac_code;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire rx_mission;
  wire [223:0] ser_tx_sym;
  wire [6:0] drv_cm2;
  wire [6:0] drv_cm1;
  wire [6:0] drv_c0;
  wire [6:0] drv_cp1;
  wire drv_load;
  wire tx_mission;

  initial forever #(RX_PERIOD / 2.0) rx_clk = ~rx_clk;
  initial begin
    #(RX_PERIOD / 3.0);
    forever #(TX_PERIOD / 2.0) tx_clk = ~tx_clk;
  end

  blt_top_netlist u_dut (
    .rx_clk        (rx_clk),
    .rx_rst_n      (rx_rst_n),
    .tx_clk        (tx_clk),
    .tx_rst_n      (tx_rst_n),
    .test_en       (1'b0),
    .afe_dec       ('0),
    .afe_err       ('0),
    .afe_cdr_lock  (1'b0),
    .pcs_link_fault(1'b0),
    .afe_dac_code  (afe_dac_code),
    .psel          (1'b0),
    .penable       (1'b0),
    .pwrite        (1'b0),
    .paddr         ('0),
    .pwdata        ('0),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .rx_mission    (rx_mission),
    .pcs_tx_sym    ('0),
    .ser_tx_sym    (ser_tx_sym),
    .drv_cm2       (drv_cm2),
    .drv_cm1       (drv_cm1),
    .drv_c0        (drv_c0),
    .drv_cp1       (drv_cp1),
    .drv_load      (drv_load),
    .tx_mission    (tx_mission)
  );

  int errors = 0;

  task automatic expect_value(input string name, input logic [27:0] value, input logic [27:0] expected);
    if (value !== expected) begin
      errors++;
      $error("%s is %b, expected %b", name, value, expected);
    end
  endtask

  task automatic expect_known(input string name, input logic [27:0] value);
    if ((^value) === 1'bx) begin
      errors++;
      $error("%s is %b", name, value);
    end
  endtask

  // Values right after reset.
  task automatic check_reset_values();
    expect_value("drv_load", drv_load, 0);
    expect_value("tx_mission", tx_mission, 1);  // mux on the PCS while the captured mode is idle
    expect_value("rx_mission", rx_mission, 0);
    expect_value("pready", pready, 1);
    expect_value("pslverr", pslverr, 0);
    expect_value("irq", irq, 0);
    expect_value("driver coefficients", {drv_cp1, drv_c0, drv_cm1, drv_cm2}, PRESET0_INIT);
    expect_known("afe_dac_code", afe_dac_code);
  endtask

  // Later the first bundle can move the mux and the driver, but nothing may
  // turn unknown.
  task automatic check_known();
    expect_known("drv_load", drv_load);
    expect_known("tx_mission", tx_mission);
    expect_known("rx_mission", rx_mission);
    expect_known("pready", pready);
    expect_known("pslverr", pslverr);
    expect_known("irq", irq);
    expect_known("driver coefficients", {drv_cp1, drv_c0, drv_cm1, drv_cm2});
    expect_known("afe_dac_code", afe_dac_code);
  endtask

  // The resets are held from time 0, so every register starts unknown and
  // only the reset can make it known.
  initial begin
    repeat (RESET_CYCLES) @(posedge rx_clk);
    repeat (RESET_CYCLES) @(posedge tx_clk);
    #(RX_PERIOD * 0.3);
    rx_rst_n = 1'b1;
    tx_rst_n = 1'b1;

    repeat (SETTLE_CYCLES) @(posedge rx_clk);
    repeat (SETTLE_CYCLES) @(posedge tx_clk);
    #(RX_PERIOD * 0.2);
    check_reset_values();

    repeat (HOLD_CYCLES) begin
      @(posedge rx_clk);
      #(RX_PERIOD * 0.2);
      check_known();
    end

    if (errors == 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
