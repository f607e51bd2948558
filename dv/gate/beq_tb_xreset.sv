`timescale 1ps / 1fs

// 16-lane netlist from an unknown start: reset, then every control output known.
module beq_tb_xreset;

  localparam realtime PERIOD = 2108.0;
  localparam int LANES = 16;
  localparam int RESET_CYCLES = 8;
  localparam int SETTLE_CYCLES = 3;
  localparam int IDLE_CYCLES = 20;
  localparam int VALID_CYCLES = 60;

  logic rx_clk = 1'b0;
  logic rx_rst_n = 1'b0;
  logic adc_valid = 1'b0;

  wire [2*LANES-1:0] dfe_dec;
  wire [  LANES-1:0] dfe_err;
  wire [  LANES-1:0] dfe_esign;
  wire               dfe_valid;
  wire [2*LANES-1:0] pcs_dec;
  wire               pcs_valid;
  wire [       31:0] prdata;
  wire               pready;
  wire               pslverr;
  wire               irq;

  initial forever #(PERIOD / 2.0) rx_clk = ~rx_clk;

  beq_top_netlist u_dut (
    .rx_clk      (rx_clk),
    .rx_rst_n    (rx_rst_n),
    .test_en     (1'b0),
    .adc_data    ('0),
    .adc_valid   (adc_valid),
    .dac_code    ('0),
    .dfe_dec     (dfe_dec),
    .dfe_err     (dfe_err),
    .dfe_esign   (dfe_esign),
    .dfe_valid   (dfe_valid),
    .pcs_dec     (pcs_dec),
    .pcs_valid   (pcs_valid),
    .adapt_freeze(1'b0),
    .psel        (1'b0),
    .penable     (1'b0),
    .pwrite      (1'b0),
    .paddr       ('0),
    .pwdata      ('0),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq)
  );

  int errors = 0;

  task automatic expect_value(input string name, input logic [31:0] value, input logic [31:0] expected);
    if (value !== expected) begin
      errors++;
      $error("%s is %b, expected %b", name, value, expected);
    end
  endtask

  task automatic expect_known(input string name, input logic [31:0] value);
    if ((^value) === 1'bx) begin
      errors++;
      $error("%s is %b", name, value);
    end
  endtask

  task automatic check_reset_values();
    expect_value("dfe_valid", dfe_valid, 0);
    expect_value("pcs_valid", pcs_valid, 0);
    expect_value("pready", pready, 1);
    expect_value("pslverr", pslverr, 0);
    expect_value("irq", irq, 0);
    expect_value("prdata", prdata, 0);
  endtask

  task automatic check_known();
    expect_known("dfe_valid", dfe_valid);
    expect_known("pcs_valid", pcs_valid);
    expect_known("pready", pready);
    expect_known("pslverr", pslverr);
    expect_known("irq", irq);
    expect_known("prdata", prdata);
  endtask

  // The reset is held from time 0, so every register starts unknown and only
  // the reset can make it known. Valid words of zero samples follow, which
  // must leave the control outputs known through both paths' latencies.
  initial begin
    repeat (RESET_CYCLES) @(posedge rx_clk);
    #(PERIOD * 0.3);
    rx_rst_n = 1'b1;

    repeat (SETTLE_CYCLES) @(posedge rx_clk);
    #(PERIOD * 0.2);
    check_reset_values();

    repeat (IDLE_CYCLES) begin
      @(posedge rx_clk);
      #(PERIOD * 0.2);
      check_reset_values();
    end

    adc_valid = 1'b1;
    repeat (VALID_CYCLES) begin
      @(posedge rx_clk);
      #(PERIOD * 0.2);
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
