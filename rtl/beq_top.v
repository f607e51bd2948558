// Receive equalizer and detector for one 106 Gb/s PAM4 lane.
module beq_top #(
    parameter LANES    = 112,
    parameter MLSD     = 1,
    parameter FFE_POST = 5
) (
    rx_clk,
    rx_rst_n,
    test_en,
    adc_data,
    adc_valid,
    dac_code,
    dfe_dec,
    dfe_err,
    dfe_esign,
    dfe_valid,
    pcs_dec,
    pcs_valid,
    adapt_freeze,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  `include "beq_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire rx_clk;
  input wire rx_rst_n;
  input wire test_en;
  input wire [BEQ_ADC_W*LANES-1:0] adc_data;
  input wire adc_valid;
  input wire [BEQ_CODE_W-1:0] dac_code;
  output wire [BEQ_DEC_W*LANES-1:0] dfe_dec;
  output wire [LANES-1:0] dfe_err;
  output wire [LANES-1:0] dfe_esign;
  output wire dfe_valid;
  output wire [BEQ_DEC_W*LANES-1:0] pcs_dec;
  output wire pcs_valid;
  input wire adapt_freeze;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BEQ_APB_ADDR_W-1:0] paddr;
  input wire [BEQ_APB_DATA_W-1:0] pwdata;
  output wire [BEQ_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  localparam integer NTAPS = FFE_POST + BEQ_FFE_PRE + 1;
  localparam integer NCOEF = NTAPS + 2;
  localparam integer SAMPLES = LANES / BEQ_SAMPLE_STRIDE;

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
  wire                        beq_reg_thr_enable;
  wire                        beq_reg_mode_request;
  wire                        beq_reg_adapt_enable;
  wire [    BEQ_U_LOG2_W-1:0] beq_reg_u_log2;
  wire [        BEQ_MU_W-1:0] beq_reg_mu_fast;
  wire [        BEQ_MU_W-1:0] beq_reg_mu_slow;
  wire [      BEQ_FAST_W-1:0] beq_reg_fast_sets;
  wire                        beq_reg_gear_restart;
  wire [           NCOEF-1:0] beq_reg_mask;
  wire [BEQ_COEF_W*NCOEF-1:0] beq_reg_limit_lower;
  wire [BEQ_COEF_W*NCOEF-1:0] beq_reg_limit_upper;
  wire [BEQ_COEF_W*NCOEF-1:0] beq_reg_next_lower;
  wire [BEQ_COEF_W*NCOEF-1:0] beq_reg_next_upper;
  wire                        beq_reg_commit;
  wire [           NCOEF-1:0] beq_reg_load;
  wire [BEQ_COEF_W*NCOEF-1:0] beq_reg_load_value;
  wire                        beq_reg_coef_reset;
  wire                        beq_reg_mon_enable;
  wire [       BEQ_WIN_W-1:0] beq_reg_win_log2;
  wire [       BEQ_WIN_W-1:0] beq_reg_period_log2;
  wire [       BEQ_MSE_W-1:0] beq_reg_mse_threshold;
  wire [    BEQ_SETTLE_W-1:0] beq_reg_settle_sets;

  wire [BEQ_COEF_W*NCOEF-1:0] beq_adapt_coef;
  wire [           NCOEF-1:0] beq_adapt_clamp;
  wire                        beq_adapt_boundary;
  wire                        beq_adapt_restart;
  wire                        beq_adapt_adapting;
  wire                        beq_adapt_slow_gear;

  wire [       BEQ_MSE_W-1:0] beq_mon_mse;
  wire [       BEQ_MSE_W-1:0] beq_mon_disagree;
  wire [   BEQ_WINDOWS_W-1:0] beq_mon_windows;
  wire                        beq_mon_settled;
  wire                        beq_mon_settled_event;
  wire                        beq_mon_mse_event;

  wire [   BEQ_Y_W*LANES-1:0] beq_ffe_y_data;
  wire                        beq_ffe_y_valid;
  wire [     BEQ_LEVEL_W-1:0] beq_ffe_y_level;
  wire [       BEQ_ISI_W-1:0] beq_ffe_y_isi;

  wire [     BEQ_PHASE_W-1:0] beq_dfe_phase;
  wire [       BEQ_DEC_W-1:0] beq_dfe_prior;
  wire [ BEQ_Y_W*SAMPLES-1:0] beq_dfe_sample_y;
  wire [     BEQ_LEVEL_W-1:0] beq_dfe_level;
  wire [       BEQ_ISI_W-1:0] beq_dfe_isi;

  wire [ BEQ_DEC_W*LANES-1:0] beq_mlsd_dec;

  wire                        beq_out_mlsd_enable;
  wire                        beq_out_mode_in_use;
  wire                        beq_out_switch_busy;
  wire                        beq_out_drop_word;
  wire                        beq_out_pcs_mlsd;

  // OBSERVATION NETS
  // The active set at the FFE input and the enables of the gated groups, read
  // by the testbench under these names. The gate enables have no other load.
  wire [BEQ_COEF_W*NTAPS-1:0] beq_coef_taps;
  wire [     BEQ_LEVEL_W-1:0] beq_coef_level;
  wire [        BEQ_H1_W-1:0] beq_coef_h1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        beq_gate_mlsd;
  wire                        beq_gate_adapt;
  wire                        beq_gate_mon;
  wire                        beq_gate_thr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beq_coef_taps  = beq_adapt_coef[0+:BEQ_COEF_W*NTAPS];
  assign beq_coef_level = beq_adapt_coef[BEQ_COEF_W*NTAPS+:BEQ_LEVEL_W];
  assign beq_coef_h1    = beq_adapt_coef[BEQ_COEF_W*(NTAPS+1)+:BEQ_H1_W];
  assign beq_gate_mlsd  = beq_out_mlsd_enable;

  // FFE
  beq_ffe #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) u_ffe (
      .clk       (rx_clk),
      .rst_n     (beq_rst_sync_n),
      .adc_data  (adc_data),
      .adc_valid (beq_adc_valid),
      .coef_taps (beq_coef_taps),
      .coef_level(beq_coef_level),
      .coef_h1   (beq_coef_h1),
      .y_data    (beq_ffe_y_data),
      .y_valid   (beq_ffe_y_valid),
      .y_level   (beq_ffe_y_level),
      .y_isi     (beq_ffe_y_isi)
  );

  // DFE
  beq_dfe #(
      .LANES(LANES)
  ) u_dfe (
      .clk         (rx_clk),
      .rst_n       (beq_rst_sync_n),
      .y_data      (beq_ffe_y_data),
      .y_valid     (beq_ffe_y_valid),
      .y_level     (beq_ffe_y_level),
      .y_isi       (beq_ffe_y_isi),
      .dac_code    (dac_code),
      .thr_enable  (beq_reg_thr_enable),
      .dfe_dec     (dfe_dec),
      .dfe_err     (dfe_err),
      .dfe_esign   (dfe_esign),
      .dfe_valid   (dfe_valid),
      .dfe_phase   (beq_dfe_phase),
      .dfe_prior   (beq_dfe_prior),
      .dfe_sample_y(beq_dfe_sample_y),
      .dfe_level   (beq_dfe_level),
      .dfe_isi     (beq_dfe_isi),
      .thr_gate    (beq_gate_thr)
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
      .pcs_mlsd    (beq_out_pcs_mlsd),
      .mlsd_enable (beq_out_mlsd_enable),
      .mode_in_use (beq_out_mode_in_use),
      .switch_busy (beq_out_switch_busy),
      .drop_word   (beq_out_drop_word)
  );

  // ADAPTATION
  beq_adapt #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST),
      .NTAPS   (NTAPS),
      .NCOEF   (NCOEF)
  ) u_adapt (
      .clk         (rx_clk),
      .rst_n       (beq_rst_sync_n),
      .test_en     (test_en),
      .adc_data    (adc_data),
      .adc_valid   (beq_adc_valid),
      .adapt_freeze(adapt_freeze),
      .adapt_enable(beq_reg_adapt_enable),
      .u_log2      (beq_reg_u_log2),
      .mu_fast     (beq_reg_mu_fast),
      .mu_slow     (beq_reg_mu_slow),
      .fast_sets   (beq_reg_fast_sets),
      .gear_restart(beq_reg_gear_restart),
      .mask        (beq_reg_mask),
      .limit_lower (beq_reg_limit_lower),
      .limit_upper (beq_reg_limit_upper),
      .next_lower  (beq_reg_next_lower),
      .next_upper  (beq_reg_next_upper),
      .commit      (beq_reg_commit),
      .load        (beq_reg_load),
      .load_value  (beq_reg_load_value),
      .coef_reset  (beq_reg_coef_reset),
      .dfe_dec     (dfe_dec),
      .dfe_esign   (dfe_esign),
      .dfe_valid   (dfe_valid),
      .dfe_phase   (beq_dfe_phase),
      .dfe_prior   (beq_dfe_prior),
      .coef        (beq_adapt_coef),
      .clamp       (beq_adapt_clamp),
      .boundary    (beq_adapt_boundary),
      .restart     (beq_adapt_restart),
      .adapting    (beq_adapt_adapting),
      .slow_gear   (beq_adapt_slow_gear),
      .gate_enable (beq_gate_adapt)
  );

  // MONITORS
  beq_monitor #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST),
      .NTAPS   (NTAPS),
      .NCOEF   (NCOEF)
  ) u_monitor (
      .clk          (rx_clk),
      .rst_n        (beq_rst_sync_n),
      .test_en      (test_en),
      .mon_enable   (beq_reg_mon_enable),
      .win_log2     (beq_reg_win_log2),
      .period_log2  (beq_reg_period_log2),
      .mse_threshold(beq_reg_mse_threshold),
      .settle_sets  (beq_reg_settle_sets),
      .dfe_dec      (dfe_dec),
      .dfe_valid    (dfe_valid),
      .dfe_prior    (beq_dfe_prior),
      .dfe_sample_y (beq_dfe_sample_y),
      .dfe_level    (beq_dfe_level),
      .dfe_isi      (beq_dfe_isi),
      .pcs_dec      (pcs_dec),
      .pcs_valid    (pcs_valid),
      .pcs_mlsd     (beq_out_pcs_mlsd),
      .coef         (beq_adapt_coef),
      .boundary     (beq_adapt_boundary),
      .restart      (beq_adapt_restart),
      .mse          (beq_mon_mse),
      .disagree     (beq_mon_disagree),
      .windows      (beq_mon_windows),
      .settled      (beq_mon_settled),
      .settled_event(beq_mon_settled_event),
      .mse_event    (beq_mon_mse_event),
      .gate_enable  (beq_gate_mon)
  );

  // REGISTERS
  beq_regs #(
      .LANES   (LANES),
      .MLSD    (MLSD),
      .FFE_POST(FFE_POST),
      .NTAPS   (NTAPS),
      .NCOEF   (NCOEF)
  ) u_regs (
      .clk          (rx_clk),
      .rst_n        (beq_rst_sync_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .thr_enable   (beq_reg_thr_enable),
      .mode_request (beq_reg_mode_request),
      .adapt_enable (beq_reg_adapt_enable),
      .u_log2       (beq_reg_u_log2),
      .mu_fast      (beq_reg_mu_fast),
      .mu_slow      (beq_reg_mu_slow),
      .fast_sets    (beq_reg_fast_sets),
      .gear_restart (beq_reg_gear_restart),
      .mask         (beq_reg_mask),
      .limit_lower  (beq_reg_limit_lower),
      .limit_upper  (beq_reg_limit_upper),
      .next_lower   (beq_reg_next_lower),
      .next_upper   (beq_reg_next_upper),
      .commit       (beq_reg_commit),
      .load         (beq_reg_load),
      .load_value   (beq_reg_load_value),
      .coef_reset   (beq_reg_coef_reset),
      .mon_enable   (beq_reg_mon_enable),
      .win_log2     (beq_reg_win_log2),
      .period_log2  (beq_reg_period_log2),
      .mse_threshold(beq_reg_mse_threshold),
      .settle_sets  (beq_reg_settle_sets),
      .coef         (beq_adapt_coef),
      .clamp        (beq_adapt_clamp),
      .adapting     (beq_adapt_adapting),
      .slow_gear    (beq_adapt_slow_gear),
      .mse          (beq_mon_mse),
      .disagree     (beq_mon_disagree),
      .windows      (beq_mon_windows),
      .settled      (beq_mon_settled),
      .settled_event(beq_mon_settled_event),
      .mse_event    (beq_mon_mse_event),
      .mode_in_use  (beq_out_mode_in_use),
      .switch_busy  (beq_out_switch_busy),
      .drop_word    (beq_out_drop_word)
  );

endmodule
