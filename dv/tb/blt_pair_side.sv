`timescale 1ps / 1fs

module blt_pair_side #(
  parameter int BG_MONITOR = 1,
  parameter int CM2_SEARCH = 1
) (
  input  wire          rx_clk,
  input  wire          rx_rst_n,
  input  wire          tx_clk,
  input  wire          tx_rst_n,
  input  wire          afe_cdr_lock,
  input  wire  [223:0] afe_dec,
  input  wire  [111:0] afe_err,
  output wire  [6:0]   afe_dac_code,
  output wire  [223:0] ser_tx_sym,
  output wire  [27:0]  drv_coef,
  output wire          rx_mission,
  output wire          tx_mission
);

  `include "blt_frame.vh"

  wire         psel;
  wire         penable;
  wire         pwrite;
  wire [11:0]  paddr;
  wire [31:0]  pwdata;
  wire [31:0]  prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire [6:0]   drv_cm2;
  wire [6:0]   drv_cm1;
  wire [6:0]   drv_c0;
  wire [6:0]   drv_cp1;
  wire         drv_load;
  logic        pcs_link_fault = 1'b0;
  logic        test_en = 1'b0;
  logic [223:0] pcs_tx_sym = '0;

  assign drv_coef = {drv_cp1, drv_c0, drv_cm1, drv_cm2};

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

  blt_tx_monitor u_txmon (
    .tx_clk    (tx_clk),
    .tx_rst_n  (tx_rst_n),
    .ser_tx_sym(ser_tx_sym),
    .pcs_count (pcs_count),
    .tx_mission(tx_mission)
  );

  function automatic int errors();
    return u_apb.errors + u_txmon.errors + u_dut.u_top_checker.failures;
  endfunction

endmodule
