// Receive equalizer and detector for one 106 Gb/s PAM4 lane.
module beq_top #(
    parameter LANES    = 112,
    parameter MLSD     = 1,
    parameter FFE_POST = 5
) (
    input  wire               rx_clk,
    input  wire               rx_rst_n,
    // Only the sequence detector has clock gates.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire               test_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [7*LANES-1:0] adc_data,
    input  wire               adc_valid,
    input  wire [        6:0] dac_code,
    output wire [2*LANES-1:0] dfe_dec,
    output wire [  LANES-1:0] dfe_err,
    output wire [  LANES-1:0] dfe_esign,
    output wire               dfe_valid,
    output wire [2*LANES-1:0] pcs_dec,
    output wire               pcs_valid,
    // The freeze level has no adaptation to act on in this version.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire               adapt_freeze,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NTAPS = FFE_POST + BEQ_FFE_PRE + 1;

  // BUILD OPTION CHECKS
  // An illegal value instantiates a module that does not exist, so elaboration
  // stops with the parameter's name in the message.
  generate
    if ((LANES < 16) || (LANES > BEQ_MAX_LANES) || (LANES % 16 != 0)) begin : g_lanes_illegal
      beq_param_error_LANES_must_be_16_to_112_in_steps_of_16 u_param_error ();
    end
    if ((MLSD != 0) && (MLSD != 1)) begin : g_mlsd_illegal
      beq_param_error_MLSD_must_be_0_or_1 u_param_error ();
    end
    if ((FFE_POST < 2) || (FFE_POST > BEQ_MAX_POST)) begin : g_ffe_post_illegal
      beq_param_error_FFE_POST_must_be_2_to_8 u_param_error ();
    end
  endgenerate

  // RESET
  // The ADC valid is masked while the block is in reset, so no word enters.
  wire beq_rst_sync_n;
  wire beq_adc_valid;

  blt_reset_sync u_reset_sync (
      .clk      (rx_clk),
      .rst_n_in (rx_rst_n),
      .rst_n_out(beq_rst_sync_n)
  );

  assign beq_adc_valid = adc_valid & beq_rst_sync_n;

  // NETS
  wire [BEQ_COEF_W*NTAPS-1:0] beq_reg_coef_taps;
  wire [     BEQ_LEVEL_W-1:0] beq_reg_coef_level;
  wire [        BEQ_H1_W-1:0] beq_reg_coef_h1;
  wire                        beq_reg_thr_enable;
  wire                        beq_reg_mode_request;

  wire [   BEQ_Y_W*LANES-1:0] beq_ffe_y_data;
  wire                        beq_ffe_y_valid;
  wire [     BEQ_LEVEL_W-1:0] beq_ffe_y_level;
  wire [       BEQ_ISI_W-1:0] beq_ffe_y_isi;

  wire [ BEQ_DEC_W*LANES-1:0] beq_mlsd_dec;

  // The MLSD enable has no load in a build without the MLSD.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        beq_out_mlsd_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        beq_out_mode_in_use;
  wire                        beq_out_switch_busy;
  wire                        beq_out_drop_word;

  // FFE
  beq_ffe #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) u_ffe (
      .clk       (rx_clk),
      .rst_n     (beq_rst_sync_n),
      .adc_data  (adc_data),
      .adc_valid (beq_adc_valid),
      .coef_taps (beq_reg_coef_taps),
      .coef_level(beq_reg_coef_level),
      .coef_h1   (beq_reg_coef_h1),
      .y_data    (beq_ffe_y_data),
      .y_valid   (beq_ffe_y_valid),
      .y_level   (beq_ffe_y_level),
      .y_isi     (beq_ffe_y_isi)
  );

  // DFE
  beq_dfe #(
      .LANES(LANES)
  ) u_dfe (
      .clk       (rx_clk),
      .rst_n     (beq_rst_sync_n),
      .y_data    (beq_ffe_y_data),
      .y_valid   (beq_ffe_y_valid),
      .y_level   (beq_ffe_y_level),
      .y_isi     (beq_ffe_y_isi),
      .dac_code  (dac_code),
      .thr_enable(beq_reg_thr_enable),
      .dfe_dec   (dfe_dec),
      .dfe_err   (dfe_err),
      .dfe_esign (dfe_esign),
      .dfe_valid (dfe_valid)
  );

  // MLSD
  generate
    if (MLSD != 0) begin : g_mlsd
      beq_mlsd #(
          .LANES(LANES)
      ) u_mlsd (
          .clk     (rx_clk),
          .rst_n   (beq_rst_sync_n),
          .test_en (test_en),
          .enable  (beq_out_mlsd_enable),
          .y_data  (beq_ffe_y_data),
          .y_level (beq_ffe_y_level),
          .y_isi   (beq_ffe_y_isi),
          .mlsd_dec(beq_mlsd_dec)
      );
    end else begin : g_no_mlsd
      assign beq_mlsd_dec = {(BEQ_DEC_W * LANES) {1'b0}};
    end
  endgenerate

  // OUTPUT SELECT
  beq_out #(
      .LANES(LANES),
      .MLSD (MLSD)
  ) u_out (
      .clk         (rx_clk),
      .rst_n       (beq_rst_sync_n),
      .mode_request(beq_reg_mode_request),
      .dfe_dec     (dfe_dec),
      .dfe_valid   (dfe_valid),
      .mlsd_dec    (beq_mlsd_dec),
      .pcs_dec     (pcs_dec),
      .pcs_valid   (pcs_valid),
      .mlsd_enable (beq_out_mlsd_enable),
      .mode_in_use (beq_out_mode_in_use),
      .switch_busy (beq_out_switch_busy),
      .drop_word   (beq_out_drop_word)
  );

  // REGISTERS
  beq_regs #(
      .LANES   (LANES),
      .MLSD    (MLSD),
      .FFE_POST(FFE_POST)
  ) u_regs (
      .clk         (rx_clk),
      .rst_n       (beq_rst_sync_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .coef_taps   (beq_reg_coef_taps),
      .coef_level  (beq_reg_coef_level),
      .coef_h1     (beq_reg_coef_h1),
      .thr_enable  (beq_reg_thr_enable),
      .mode_request(beq_reg_mode_request),
      .mode_in_use (beq_out_mode_in_use),
      .switch_busy (beq_out_switch_busy),
      .drop_word   (beq_out_drop_word)
  );

  // No interrupt source exists yet.
  assign irq = 1'b0;

endmodule
