// Netlist wrapper that gives the synthesized 16-lane top the parameters and internal names of the RTL top.
module beq_top #(
  parameter int LANES    = 112,
  parameter int MLSD     = 1,
  parameter int FFE_POST = 5
) (
  input  wire               rx_clk,
  input  wire               rx_rst_n,
  input  wire               test_en,
  input  wire [7*LANES-1:0] adc_data,
  input  wire               adc_valid,
  input  wire [        6:0] dac_code,
  output wire [2*LANES-1:0] dfe_dec,
  output wire [  LANES-1:0] dfe_err,
  output wire [  LANES-1:0] dfe_esign,
  output wire               dfe_valid,
  output wire [2*LANES-1:0] pcs_dec,
  output wire               pcs_valid,
  input  wire               adapt_freeze,
  input  wire               psel,
  input  wire               penable,
  input  wire               pwrite,
  input  wire [       11:0] paddr,
  input  wire [       31:0] pwdata,
  output wire [       31:0] prdata,
  output wire               pready,
  output wire               pslverr,
  output wire               irq
);

  `include "beq_defs.vh"

  localparam int NTAPS = FFE_POST + BEQ_FFE_PRE + 1;

  // The netlist is the 16-lane build only.
  if (LANES != 16 || MLSD != 1 || FFE_POST != 5) begin : g_build_check
    $fatal(1, "the netlist is the 16-lane build, not LANES=%0d MLSD=%0d FFE_POST=%0d", LANES, MLSD, FFE_POST);
  end

  beq_top_netlist u_netlist (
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

  // INTERNAL NAMES
  // The bench reads the active set, the clock-gate enables and the bound
  // checker's counts, which the netlist lacks. They are left floating here,
  // so only tests that judge the ports alone can run on the netlist.
  wire [BEQ_COEF_W*NTAPS-1:0] beq_coef_taps;
  wire [     BEQ_LEVEL_W-1:0] beq_coef_level;
  wire [        BEQ_H1_W-1:0] beq_coef_h1;
  wire                        beq_gate_mlsd;
  wire                        beq_gate_adapt;
  wire                        beq_gate_mon;
  wire                        beq_gate_thr;

  beq_gate_checker #(.COEFS(NTAPS + 2)) u_top_checker ();

endmodule

module beq_gate_checker #(
  parameter int COEFS = 10
);
  logic [COEFS-1:0] limit_violation = '0;
  int adapt_idle_on = 0;
  int adapt_idle_cycles = 0;
  int dfe_mlsd_on = 0;
  int dfe_cycles = 0;
  int mon_idle_on = 0;
  int mon_idle_cycles = 0;
endmodule
