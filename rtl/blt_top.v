// Link-training controller for one 106 Gb/s PAM4 lane.
module blt_top #(
    parameter BG_MONITOR = 1,
    parameter CM2_SEARCH = 1
) (
    input  wire         rx_clk,
    // The receive reset also enters the transmit domain as a level, through
    // the bundle capture's own synchronizer.
    /* verilator lint_off SYNCASYNCNET */
    input  wire         rx_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  wire         tx_clk,
    input  wire         tx_rst_n,
    input  wire         test_en,
    input  wire [223:0] afe_dec,
    input  wire [111:0] afe_err,
    input  wire         afe_cdr_lock,
    input  wire         pcs_link_fault,
    output wire [  6:0] afe_dac_code,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 11:0] paddr,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq,
    output wire         rx_mission,
    input  wire [223:0] pcs_tx_sym,
    output wire [223:0] ser_tx_sym,
    output wire [  6:0] drv_cm2,
    output wire [  6:0] drv_cm1,
    output wire [  6:0] drv_c0,
    output wire [  6:0] drv_cp1,
    output wire         drv_load,
    output wire         tx_mission
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_frame.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUILD OPTION CHECKS
  // An illegal value instantiates a module that does not exist, so elaboration
  // stops with the parameter's name in the message.
  generate
    if ((BG_MONITOR != 0) && (BG_MONITOR != 1)) begin : g_bg_monitor_illegal
      blt_param_error_BG_MONITOR_must_be_0_or_1 u_param_error ();
    end
    if ((CM2_SEARCH != 0) && (CM2_SEARCH != 1)) begin : g_cm2_search_illegal
      blt_param_error_CM2_SEARCH_must_be_0_or_1 u_param_error ();
    end
  endgenerate

  // RESETS AND SYNCHRONIZERS
  wire rx_rst_sync_n;
  wire tx_rst_sync_n;
  wire rx_cdr_lock;
  wire rx_link_fault;
  wire rx_tx_ready;
  wire rx_tx_mission;

  blt_reset_sync u_rx_reset_sync (
      .clk      (rx_clk),
      .rst_n_in (rx_rst_n),
      .rst_n_out(rx_rst_sync_n)
  );

  blt_reset_sync u_tx_reset_sync (
      .clk      (tx_clk),
      .rst_n_in (tx_rst_n),
      .rst_n_out(tx_rst_sync_n)
  );

  blt_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_cdr_lock_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_sync_n),
      .d    (afe_cdr_lock),
      .q    (rx_cdr_lock)
  );

  blt_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_link_fault_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_sync_n),
      .d    (pcs_link_fault),
      .q    (rx_link_fault)
  );

  // RECEIVE NETS
  wire                          blt_dfr_clk;
  wire                          blt_dfr_clock_enable;
  wire                          blt_dfr_search_restart;
  wire                          blt_dfr_frame_good_raw;
  wire                          blt_dfr_frame_end_raw;
  wire                          blt_dfr_frame_pending_raw;
  wire                          blt_dfr_locked_raw;
  wire                          blt_dfr_crc_error_raw;
  wire                          blt_dfr_lock_loss_raw;
  wire                          blt_dfr_frame_good;
  wire                          blt_dfr_frame_end;
  wire                          blt_dfr_frame_pending;
  wire                          blt_dfr_locked;
  wire                          blt_dfr_crc_error;
  wire                          blt_dfr_lock_loss;
  wire [           FIELD_W-1:0] blt_dfr_rx_req_field;
  wire [           FIELD_W-1:0] blt_dfr_rx_sts_field;

  wire [        COEF_BUS_W-1:0] blt_rsp_coef;
  wire                          blt_rsp_coef_valid;
  wire [                   7:0] blt_rsp_tap_status;
  wire                          blt_rsp_fallback;
  wire                          blt_rsp_count_enable;

  wire                          blt_req_cmd_valid;
  wire [                   1:0] blt_req_cmd_type;
  wire [                   1:0] blt_req_cmd_tap;
  wire [                   1:0] blt_req_cmd_preset;
  wire                          blt_req_cmd_ready;
  wire                          blt_req_res_valid;
  wire [             RES_W-1:0] blt_req_res_code;
  wire [           FIELD_W-1:0] blt_req_tx_req_field;
  wire                          blt_req_init_done;
  wire                          blt_req_busy;
  wire                          blt_req_fail;
  wire                          blt_req_timeout_pulse;
  wire                          blt_req_retry_pulse;
  wire                          blt_req_handshake_pulse;

  wire                          blt_sup_slot_tick;
  wire [       SUP_STATE_W-1:0] blt_sup_state;
  wire [           CAUSE_W-1:0] blt_sup_last_cause;
  wire [                   7:0] blt_sup_restart_count;
  wire                          blt_sup_train_start;
  wire                          blt_sup_train_blind;
  wire                          blt_sup_go_idle;
  wire                          blt_sup_local_ready;
  wire [            MODE_W-1:0] blt_sup_mode;
  wire                          blt_sup_mission;
  wire                          blt_sup_partner_ready_seen;
  wire                          blt_sup_mission_entered;
  wire                          blt_sup_failed_entered;
  wire                          blt_sup_restart_pulse;
  wire                          blt_sup_req_fail;

  wire                          blt_reg_ctrl_start;
  wire                          blt_reg_ctrl_restart;
  wire                          blt_reg_ctrl_stop;
  wire                          blt_reg_cfg_auto;
  wire                          blt_reg_cfg_climb_en;
  wire                          blt_reg_cfg_fault_en;
  wire                          blt_reg_cfg_bg_en;
  wire [                   3:0] blt_reg_cfg_max_restarts;
  wire [           TIMER_W-1:0] blt_reg_cfg_train_timeout;
  wire [           TIMER_W-1:0] blt_reg_cfg_lock_timeout;
  wire [           TIMER_W-1:0] blt_reg_cfg_req_timeout;
  wire [                   3:0] blt_reg_cfg_req_retries;
  wire [                   7:0] blt_reg_cfg_hold_min;
  wire [                   7:0] blt_reg_cfg_blind_slots;
  wire [                   7:0] blt_reg_cfg_wait_slots;
  wire [           TIMER_W-1:0] blt_reg_cfg_done_timeout;
  wire [           TIMER_W-1:0] blt_reg_cfg_fault_slots;
  wire [                   3:0] blt_reg_cfg_lock_good;
  wire [                   3:0] blt_reg_cfg_loss_bad;
  wire [           TIMER_W-1:0] blt_reg_cfg_fallback_slots;
  wire [        COEF_BUS_W-1:0] blt_reg_cfg_recovery;
  wire [        COEF_BUS_W-1:0] blt_reg_cfg_tap_min;
  wire [        COEF_BUS_W-1:0] blt_reg_cfg_tap_max;
  wire [             SUM_W-1:0] blt_reg_cfg_sum_max;
  wire [PRESETS*COEF_BUS_W-1:0] blt_reg_cfg_presets;
  wire [                   4:0] blt_reg_cfg_exp_n;
  wire [                   1:0] blt_reg_cfg_dwell_scale;
  wire [                   7:0] blt_reg_cfg_settle;
  wire [        EYE_GROUPS-1:0] blt_reg_cfg_lane_mask;
  wire [                   7:0] blt_reg_cfg_win_budget;
  wire [                   9:0] blt_reg_cfg_hs_budget;
  wire [           TIMER_W-1:0] blt_reg_cfg_bg_interval;
  wire                          blt_reg_sw_cmd_valid;
  wire [                   1:0] blt_reg_sw_cmd_type;
  wire [                   1:0] blt_reg_sw_cmd_tap;
  wire [                   1:0] blt_reg_sw_cmd_preset;
  wire                          blt_reg_sw_cmd_ready;
  wire                          blt_reg_sw_res_valid;
  wire                          blt_reg_eye_start;

  wire                          blt_eye_win_start;
  wire                          blt_eye_bg_mode;
  wire                          blt_eye_win_busy;
  wire                          blt_eye_win_abort;
  wire                          blt_eye_win_done;
  wire [        EYE_CODE_W-1:0] blt_eye_dac_code;
  wire [    3*EYE_HEIGHT_W-1:0] blt_eye_heights;
  wire [      EYE_HEIGHT_W-1:0] blt_eye_min_height;
  wire [                   1:0] blt_eye_worst_eye;
  wire [         EYE_FIG_W-1:0] blt_eye_closed_fig;
  wire [      6*EYE_CODE_W-1:0] blt_eye_edges;
  // Gate enables, the launch strobe and the engine state are read by the
  // testbench only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        EYE_GROUPS-1:0] blt_eye_group_enable;
  wire                          blt_frm_gate_enable;
  wire                          blt_bdl_launch;
  wire [       REQ_STATE_W-1:0] blt_req_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          blt_eye_bg_win_done;

  wire                          blt_hcl_start;
  wire                          blt_hcl_abort;
  wire                          blt_hcl_clear;
  wire                          blt_hcl_cmd_valid;
  wire [                   1:0] blt_hcl_cmd_type;
  wire [                   1:0] blt_hcl_cmd_tap;
  wire [                   1:0] blt_hcl_cmd_preset;
  wire                          blt_hcl_cmd_ready;
  wire                          blt_hcl_res_valid;
  wire                          blt_hcl_win_start;
  wire                          blt_hcl_win_done;
  wire                          blt_hcl_done;
  wire                          blt_hcl_busy;
  wire [                   1:0] blt_hcl_best_preset;
  wire [                   1:0] blt_hcl_reason;
  wire [                   7:0] blt_hcl_final_min;
  wire [                   3:0] blt_hcl_lock_mask;
  wire [                  23:0] blt_hcl_offsets;
  wire [                   7:0] blt_hcl_windows;
  wire [                  15:0] blt_hcl_handshakes;

  wire [           FIELD_W-1:0] blt_bdl_sts_field;
  wire                          blt_bdl_toggle;
  wire [          BUNDLE_W-1:0] blt_bdl_bundle;

  // TRANSMIT NETS
  wire [           FIELD_W-1:0] blt_cap_req;
  wire [           FIELD_W-1:0] blt_cap_sts;
  wire [            MODE_W-1:0] blt_cap_mode;
  wire [        COEF_BUS_W-1:0] blt_cap_drv_coef;
  wire                          blt_cap_tx_ready;
  wire                          blt_frm_tx_mission;

  // TRANSMIT STATUS BACK INTO RECEIVE
  blt_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_tx_ready_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_sync_n),
      .d    (blt_cap_tx_ready),
      .q    (rx_tx_ready)
  );

  blt_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_tx_mission_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_sync_n),
      .d    (blt_frm_tx_mission),
      .q    (rx_tx_mission)
  );

  // DEFRAMER CLOCK GATE
  blt_clock_gate u_dfr_clock_gate (
      .clk    (rx_clk),
      .enable (blt_dfr_clock_enable),
      .test_en(test_en),
      .gclk   (blt_dfr_clk)
  );

  // DEFRAMER
  blt_deframer u_deframer (
      .clk           (blt_dfr_clk),
      .rst_n         (rx_rst_sync_n),
      .search_restart(blt_dfr_search_restart),
      .afe_dec       (afe_dec),
      .cfg_lock_good (blt_reg_cfg_lock_good),
      .cfg_loss_bad  (blt_reg_cfg_loss_bad),
      .frame_good    (blt_dfr_frame_good_raw),
      .rx_req_field  (blt_dfr_rx_req_field),
      .rx_sts_field  (blt_dfr_rx_sts_field),
      .frame_end     (blt_dfr_frame_end_raw),
      .frame_pending (blt_dfr_frame_pending_raw),
      .locked        (blt_dfr_locked_raw),
      .crc_error     (blt_dfr_crc_error_raw),
      .lock_loss     (blt_dfr_lock_loss_raw)
  );

  // RECEIVE GLUE
  blt_rx_glue #(
      .BG_MONITOR(BG_MONITOR)
  ) u_rx_glue (
      .clk                  (rx_clk),
      .rst_n                (rx_rst_sync_n),
      .test_en              (test_en),
      .slot_tick            (blt_sup_slot_tick),
      .sup_state            (blt_sup_state),
      .sup_mission          (blt_sup_mission),
      .sup_train_start      (blt_sup_train_start),
      .sup_go_idle          (blt_sup_go_idle),
      .sup_restart_pulse    (blt_sup_restart_pulse),
      .sup_failed_entered   (blt_sup_failed_entered),
      .cfg_climb_en         (blt_reg_cfg_climb_en),
      .cfg_bg_en            (blt_reg_cfg_bg_en),
      .cfg_bg_interval      (blt_reg_cfg_bg_interval),
      .dfr_clock_enable     (blt_dfr_clock_enable),
      .dfr_search_restart   (blt_dfr_search_restart),
      .dfr_frame_good_raw   (blt_dfr_frame_good_raw),
      .dfr_frame_end_raw    (blt_dfr_frame_end_raw),
      .dfr_frame_pending_raw(blt_dfr_frame_pending_raw),
      .dfr_locked_raw       (blt_dfr_locked_raw),
      .dfr_crc_error_raw    (blt_dfr_crc_error_raw),
      .dfr_lock_loss_raw    (blt_dfr_lock_loss_raw),
      .dfr_frame_good       (blt_dfr_frame_good),
      .dfr_frame_end        (blt_dfr_frame_end),
      .dfr_frame_pending    (blt_dfr_frame_pending),
      .dfr_locked           (blt_dfr_locked),
      .dfr_crc_error        (blt_dfr_crc_error),
      .dfr_lock_loss        (blt_dfr_lock_loss),
      .hcl_cmd_valid        (blt_hcl_cmd_valid),
      .hcl_cmd_type         (blt_hcl_cmd_type),
      .hcl_cmd_tap          (blt_hcl_cmd_tap),
      .hcl_cmd_preset       (blt_hcl_cmd_preset),
      .sw_cmd_valid         (blt_reg_sw_cmd_valid),
      .sw_cmd_type          (blt_reg_sw_cmd_type),
      .sw_cmd_tap           (blt_reg_sw_cmd_tap),
      .sw_cmd_preset        (blt_reg_sw_cmd_preset),
      .req_cmd_ready        (blt_req_cmd_ready),
      .req_res_valid        (blt_req_res_valid),
      .req_fail             (blt_req_fail),
      .req_cmd_valid        (blt_req_cmd_valid),
      .req_cmd_type         (blt_req_cmd_type),
      .req_cmd_tap          (blt_req_cmd_tap),
      .req_cmd_preset       (blt_req_cmd_preset),
      .hcl_cmd_ready        (blt_hcl_cmd_ready),
      .sw_cmd_ready         (blt_reg_sw_cmd_ready),
      .hcl_res_valid        (blt_hcl_res_valid),
      .sw_res_valid         (blt_reg_sw_res_valid),
      .sup_req_fail         (blt_sup_req_fail),
      .hcl_start            (blt_hcl_start),
      .hcl_abort            (blt_hcl_abort),
      .hcl_clear            (blt_hcl_clear),
      .hcl_win_start        (blt_hcl_win_start),
      .sw_win_start         (blt_reg_eye_start),
      .eye_win_busy         (blt_eye_win_busy),
      .eye_win_done         (blt_eye_win_done),
      .eye_win_start        (blt_eye_win_start),
      .eye_win_abort        (blt_eye_win_abort),
      .eye_bg_mode          (blt_eye_bg_mode),
      .hcl_win_done         (blt_hcl_win_done),
      .bg_win_done          (blt_eye_bg_win_done)
  );

  // RESPONDER
  // The fallback count runs in training and failed.
  assign blt_rsp_count_enable = (blt_sup_state == SUP_TRAIN) || (blt_sup_state == SUP_FAILED);

  blt_responder u_responder (
      .clk               (rx_clk),
      .rst_n             (rx_rst_sync_n),
      .frame_good        (blt_dfr_frame_good),
      .rx_req_field      (blt_dfr_rx_req_field),
      .cfg_tap_min       (blt_reg_cfg_tap_min),
      .cfg_tap_max       (blt_reg_cfg_tap_max),
      .cfg_sum_max       (blt_reg_cfg_sum_max),
      .cfg_presets       (blt_reg_cfg_presets),
      .count_enable      (blt_rsp_count_enable),
      .slot_tick         (blt_sup_slot_tick),
      .cfg_fallback_slots(blt_reg_cfg_fallback_slots),
      .cfg_recovery      (blt_reg_cfg_recovery),
      .coef              (blt_rsp_coef),
      .coef_valid        (blt_rsp_coef_valid),
      .tap_status        (blt_rsp_tap_status),
      .fallback          (blt_rsp_fallback)
  );

  // REQUEST ENGINE
  blt_req_engine u_req_engine (
      .clk            (rx_clk),
      .rst_n          (rx_rst_sync_n),
      .slot_tick      (blt_sup_slot_tick),
      .frame_good     (blt_dfr_frame_good),
      .rx_sts_field   (blt_dfr_rx_sts_field),
      .start_init     (blt_sup_train_start),
      .start_blind    (blt_sup_train_blind),
      .go_idle        (blt_sup_go_idle),
      .cmd_valid      (blt_req_cmd_valid),
      .cmd_type       (blt_req_cmd_type),
      .cmd_tap        (blt_req_cmd_tap),
      .cmd_preset     (blt_req_cmd_preset),
      .cmd_ready      (blt_req_cmd_ready),
      .res_valid      (blt_req_res_valid),
      .res_code       (blt_req_res_code),
      .tx_req_field   (blt_req_tx_req_field),
      .state          (blt_req_state),
      .init_done      (blt_req_init_done),
      .busy           (blt_req_busy),
      .fail           (blt_req_fail),
      .timeout_pulse  (blt_req_timeout_pulse),
      .retry_pulse    (blt_req_retry_pulse),
      .handshake_pulse(blt_req_handshake_pulse),
      .cfg_req_timeout(blt_reg_cfg_req_timeout),
      .cfg_req_retries(blt_reg_cfg_req_retries),
      .cfg_hold_min   (blt_reg_cfg_hold_min),
      .cfg_blind_slots(blt_reg_cfg_blind_slots),
      .lock_mask      (blt_hcl_lock_mask)
  );

  // SUPERVISOR
  blt_supervisor u_supervisor (
      .clk               (rx_clk),
      .rst_n             (rx_rst_sync_n),
      .cdr_lock          (rx_cdr_lock),
      .link_fault        (rx_link_fault),
      .ctrl_start        (blt_reg_ctrl_start),
      .ctrl_restart      (blt_reg_ctrl_restart),
      .ctrl_stop         (blt_reg_ctrl_stop),
      .cfg_auto          (blt_reg_cfg_auto),
      .cfg_climb_en      (blt_reg_cfg_climb_en),
      .cfg_fault_en      (blt_reg_cfg_fault_en),
      .cfg_max_restarts  (blt_reg_cfg_max_restarts),
      .cfg_train_timeout (blt_reg_cfg_train_timeout),
      .cfg_lock_timeout  (blt_reg_cfg_lock_timeout),
      .cfg_done_timeout  (blt_reg_cfg_done_timeout),
      .cfg_wait_slots    (blt_reg_cfg_wait_slots),
      .cfg_fault_slots   (blt_reg_cfg_fault_slots),
      .dfr_locked        (blt_dfr_locked),
      .dfr_lock_loss     (blt_dfr_lock_loss),
      .frame_good        (blt_dfr_frame_good),
      .rx_sts_field      (blt_dfr_rx_sts_field),
      .req_fail          (blt_sup_req_fail),
      .req_init_done     (blt_req_init_done),
      .hcl_done          (blt_hcl_done),
      .tx_ready          (rx_tx_ready),
      .slot_tick         (blt_sup_slot_tick),
      .state             (blt_sup_state),
      .last_cause        (blt_sup_last_cause),
      .restart_count     (blt_sup_restart_count),
      .train_start       (blt_sup_train_start),
      .train_blind       (blt_sup_train_blind),
      .go_idle           (blt_sup_go_idle),
      .local_ready       (blt_sup_local_ready),
      .mode              (blt_sup_mode),
      .mission           (blt_sup_mission),
      .partner_ready_seen(blt_sup_partner_ready_seen),
      .mission_entered   (blt_sup_mission_entered),
      .failed_entered    (blt_sup_failed_entered),
      .restart_pulse     (blt_sup_restart_pulse)
  );

  assign rx_mission = blt_sup_mission;

  // EYE MONITOR
  blt_eye_monitor #(
      .BG_MONITOR(BG_MONITOR)
  ) u_eye_monitor (
      .clk            (rx_clk),
      .rst_n          (rx_rst_sync_n),
      .test_en        (test_en),
      .afe_dec        (afe_dec),
      .afe_err        (afe_err),
      .win_start      (blt_eye_win_start),
      .win_abort      (blt_eye_win_abort),
      .bg_mode        (blt_eye_bg_mode),
      .cfg_exp_n      (blt_reg_cfg_exp_n),
      .cfg_dwell_scale(blt_reg_cfg_dwell_scale),
      .cfg_settle     (blt_reg_cfg_settle),
      .cfg_lane_mask  (blt_reg_cfg_lane_mask),
      .win_busy       (blt_eye_win_busy),
      .win_done       (blt_eye_win_done),
      .dac_code       (blt_eye_dac_code),
      .heights        (blt_eye_heights),
      .min_height     (blt_eye_min_height),
      .worst_eye      (blt_eye_worst_eye),
      .closed_fig     (blt_eye_closed_fig),
      .edges          (blt_eye_edges),
      .group_enable   (blt_eye_group_enable)
  );

  assign afe_dac_code = blt_eye_dac_code;

  // HILL CLIMBER
  blt_hill_climber #(
      .CM2_SEARCH(CM2_SEARCH)
  ) u_hill_climber (
      .clk           (rx_clk),
      .rst_n         (rx_rst_sync_n),
      .start         (blt_hcl_start),
      .abort         (blt_hcl_abort),
      .clear         (blt_hcl_clear),
      .cfg_win_budget(blt_reg_cfg_win_budget),
      .cfg_hs_budget (blt_reg_cfg_hs_budget),
      .lock_loss     (blt_dfr_lock_loss),
      .cmd_valid     (blt_hcl_cmd_valid),
      .cmd_type      (blt_hcl_cmd_type),
      .cmd_tap       (blt_hcl_cmd_tap),
      .cmd_preset    (blt_hcl_cmd_preset),
      .cmd_ready     (blt_hcl_cmd_ready),
      .res_valid     (blt_hcl_res_valid),
      .res_code      (blt_req_res_code),
      .win_start     (blt_hcl_win_start),
      .win_done      (blt_hcl_win_done),
      .min_height    (blt_eye_min_height),
      .closed_fig    (blt_eye_closed_fig),
      .done          (blt_hcl_done),
      .busy          (blt_hcl_busy),
      .best_preset   (blt_hcl_best_preset),
      .reason        (blt_hcl_reason),
      .final_min     (blt_hcl_final_min),
      .lock_mask     (blt_hcl_lock_mask),
      .offsets       (blt_hcl_offsets),
      .windows       (blt_hcl_windows),
      .handshakes    (blt_hcl_handshakes)
  );

  // REGISTERS
  blt_regs #(
      .BG_MONITOR(BG_MONITOR),
      .CM2_SEARCH(CM2_SEARCH)
  ) u_regs (
      .clk                (rx_clk),
      .rst_n              (rx_rst_sync_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .ctrl_start         (blt_reg_ctrl_start),
      .ctrl_restart       (blt_reg_ctrl_restart),
      .ctrl_stop          (blt_reg_ctrl_stop),
      .cfg_auto           (blt_reg_cfg_auto),
      .cfg_climb_en       (blt_reg_cfg_climb_en),
      .cfg_fault_en       (blt_reg_cfg_fault_en),
      .cfg_bg_en          (blt_reg_cfg_bg_en),
      .cfg_max_restarts   (blt_reg_cfg_max_restarts),
      .cfg_train_timeout  (blt_reg_cfg_train_timeout),
      .cfg_lock_timeout   (blt_reg_cfg_lock_timeout),
      .cfg_req_timeout    (blt_reg_cfg_req_timeout),
      .cfg_req_retries    (blt_reg_cfg_req_retries),
      .cfg_hold_min       (blt_reg_cfg_hold_min),
      .cfg_blind_slots    (blt_reg_cfg_blind_slots),
      .cfg_wait_slots     (blt_reg_cfg_wait_slots),
      .cfg_done_timeout   (blt_reg_cfg_done_timeout),
      .cfg_fault_slots    (blt_reg_cfg_fault_slots),
      .cfg_lock_good      (blt_reg_cfg_lock_good),
      .cfg_loss_bad       (blt_reg_cfg_loss_bad),
      .cfg_fallback_slots (blt_reg_cfg_fallback_slots),
      .cfg_tap_min        (blt_reg_cfg_tap_min),
      .cfg_tap_max        (blt_reg_cfg_tap_max),
      .cfg_sum_max        (blt_reg_cfg_sum_max),
      .cfg_presets        (blt_reg_cfg_presets),
      .cfg_recovery       (blt_reg_cfg_recovery),
      .cfg_exp_n          (blt_reg_cfg_exp_n),
      .cfg_dwell_scale    (blt_reg_cfg_dwell_scale),
      .cfg_settle         (blt_reg_cfg_settle),
      .cfg_lane_mask      (blt_reg_cfg_lane_mask),
      .cfg_win_budget     (blt_reg_cfg_win_budget),
      .cfg_hs_budget      (blt_reg_cfg_hs_budget),
      .cfg_bg_interval    (blt_reg_cfg_bg_interval),
      .sw_cmd_valid       (blt_reg_sw_cmd_valid),
      .sw_cmd_type        (blt_reg_sw_cmd_type),
      .sw_cmd_tap         (blt_reg_sw_cmd_tap),
      .sw_cmd_preset      (blt_reg_sw_cmd_preset),
      .sw_cmd_ready       (blt_reg_sw_cmd_ready),
      .sw_res_valid       (blt_reg_sw_res_valid),
      .sw_res_code        (blt_req_res_code),
      .eye_start          (blt_reg_eye_start),
      .sup_state          (blt_sup_state),
      .sup_last_cause     (blt_sup_last_cause),
      .sup_restart_count  (blt_sup_restart_count),
      .sup_partner_ready  (blt_sup_partner_ready_seen),
      .sup_train_start    (blt_sup_train_start),
      .sup_go_idle        (blt_sup_go_idle),
      .sup_mission_entered(blt_sup_mission_entered),
      .sup_failed_entered (blt_sup_failed_entered),
      .sup_restart_pulse  (blt_sup_restart_pulse),
      .rsp_fallback       (blt_rsp_fallback),
      .sup_local_ready    (blt_sup_local_ready),
      .dfr_locked         (blt_dfr_locked),
      .dfr_frame_good     (blt_dfr_frame_good),
      .dfr_rx_req_field   (blt_dfr_rx_req_field),
      .dfr_rx_sts_field   (blt_dfr_rx_sts_field),
      .dfr_crc_error      (blt_dfr_crc_error),
      .dfr_lock_loss      (blt_dfr_lock_loss),
      .tx_ready           (rx_tx_ready),
      .tx_mission         (rx_tx_mission),
      .rsp_coef           (blt_rsp_coef),
      .rsp_coef_valid     (blt_rsp_coef_valid),
      .rsp_tap_status     (blt_rsp_tap_status),
      .req_tx_req_field   (blt_req_tx_req_field),
      .req_busy           (blt_req_busy),
      .req_timeout_pulse  (blt_req_timeout_pulse),
      .req_retry_pulse    (blt_req_retry_pulse),
      .req_handshake_pulse(blt_req_handshake_pulse),
      .eye_busy           (blt_eye_win_busy),
      .eye_win_done       (blt_eye_win_done),
      .eye_bg_win_done    (blt_eye_bg_win_done),
      .eye_heights        (blt_eye_heights),
      .eye_min_height     (blt_eye_min_height),
      .eye_worst_eye      (blt_eye_worst_eye),
      .eye_closed_fig     (blt_eye_closed_fig),
      .eye_edges          (blt_eye_edges),
      .hcl_busy           (blt_hcl_busy),
      .hcl_done           (blt_hcl_done),
      .hcl_best_preset    (blt_hcl_best_preset),
      .hcl_reason         (blt_hcl_reason),
      .hcl_final_min      (blt_hcl_final_min),
      .hcl_lock_mask      (blt_hcl_lock_mask),
      .hcl_offsets        (blt_hcl_offsets),
      .hcl_windows        (blt_hcl_windows),
      .hcl_handshakes     (blt_hcl_handshakes)
  );

  // BUNDLE LAUNCH
  assign blt_bdl_sts_field = {
    {(FIELD_W - STS_READY_BIT - 1) {1'b0}}, blt_sup_local_ready, blt_rsp_tap_status
  };

  blt_bundle_launch u_bundle_launch (
      .clk          (rx_clk),
      .rst_n        (rx_rst_sync_n),
      .slot_tick    (blt_sup_slot_tick),
      .frame_end    (blt_dfr_frame_end),
      .frame_pending(blt_dfr_frame_pending),
      .req_field    (blt_req_tx_req_field),
      .sts_field    (blt_bdl_sts_field),
      .coef         (blt_rsp_coef),
      .coef_valid   (blt_rsp_coef_valid),
      .mode         (blt_sup_mode),
      .tx_ready     (rx_tx_ready),
      .toggle       (blt_bdl_toggle),
      .bundle       (blt_bdl_bundle),
      .launch       (blt_bdl_launch)
  );

  // BUNDLE CAPTURE
  blt_bundle_capture u_bundle_capture (
      .clk     (tx_clk),
      .rst_n   (tx_rst_sync_n),
      .rx_rst_n(rx_rst_n),
      .toggle  (blt_bdl_toggle),
      .bundle  (blt_bdl_bundle),
      .cap_req (blt_cap_req),
      .cap_sts (blt_cap_sts),
      .cap_mode(blt_cap_mode),
      .drv_coef(blt_cap_drv_coef),
      .drv_load(drv_load),
      .tx_ready(blt_cap_tx_ready)
  );

  assign drv_cm2 = blt_cap_drv_coef[TAP_CM2*COEF_W+:COEF_W];
  assign drv_cm1 = blt_cap_drv_coef[TAP_CM1*COEF_W+:COEF_W];
  assign drv_c0  = blt_cap_drv_coef[TAP_C0*COEF_W+:COEF_W];
  assign drv_cp1 = blt_cap_drv_coef[TAP_CP1*COEF_W+:COEF_W];

  // FRAMER
  blt_framer u_framer (
      .clk        (tx_clk),
      .rst_n      (tx_rst_sync_n),
      .test_en    (test_en),
      .cap_mode   (blt_cap_mode),
      .cap_req    (blt_cap_req),
      .cap_sts    (blt_cap_sts),
      .pcs_tx_sym (pcs_tx_sym),
      .ser_tx_sym (ser_tx_sym),
      .tx_mission (blt_frm_tx_mission),
      .gate_enable(blt_frm_gate_enable)
  );

  assign tx_mission = blt_frm_tx_mission;

endmodule
