module m01_stall (
    input wire         rx_clk,
    input wire         rst_n,
    input wire         test_en,
    input wire         slot_tick,
    input wire [  2:0] sup_state,
    input wire         sup_mission,
    input wire         sup_train_start,
    input wire         sup_go_idle,
    input wire         sup_restart_pulse,
    input wire         sup_failed_entered,
    input wire         cfg_climb_en,
    input wire         cfg_bg_en,
    input wire [ 15:0] cfg_bg_interval,
    input wire [223:0] afe_dec,
    input wire [  3:0] cfg_lock_good,
    input wire [  3:0] cfg_loss_bad,
    input wire [ 15:0] req_field,
    input wire [ 15:0] sts_field,
    input wire [ 27:0] coef,
    input wire         coef_valid,
    input wire [  1:0] mode,
    input wire         tx_ready,
    input wire         hcl_cmd_valid,
    input wire [  1:0] hcl_cmd_type,
    input wire [  1:0] hcl_cmd_tap,
    input wire [  1:0] hcl_cmd_preset,
    input wire         sw_cmd_valid,
    input wire [  1:0] sw_cmd_type,
    input wire [  1:0] sw_cmd_tap,
    input wire [  1:0] sw_cmd_preset,
    input wire         req_cmd_ready,
    input wire         req_res_valid,
    input wire         req_fail,
    input wire         hcl_win_start,
    input wire         sw_win_start,
    input wire         eye_win_busy,
    input wire         eye_win_done
);

  // START IN RESET
  reg first = 1'b1;

  always @(posedge rx_clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // DEFRAMER, GLUE AND LAUNCH AS WIRED IN BLT_TOP
  // Everything else of the top is left free, which covers every behaviour of
  // the supervisor, the request engine and the registers.
  wire        dfr_clk;
  wire        clock_enable;
  wire        search_restart;
  wire        good_raw;
  wire        end_raw;
  wire        pending_raw;
  wire        locked_raw;
  wire        crc_raw;
  wire        loss_raw;
  wire        frame_end;
  wire        frame_pending;
  wire [15:0] rx_req_field;
  wire [15:0] rx_sts_field;

  blt_clock_gate u_gate (
      .clk    (rx_clk),
      .enable (clock_enable),
      .test_en(test_en),
      .gclk   (dfr_clk)
  );

  blt_deframer u_deframer (
      .clk           (dfr_clk),
      .rst_n         (rst_n),
      .search_restart(search_restart),
      .afe_dec       (afe_dec),
      .cfg_lock_good (cfg_lock_good),
      .cfg_loss_bad  (cfg_loss_bad),
      .frame_good    (good_raw),
      .rx_req_field  (rx_req_field),
      .rx_sts_field  (rx_sts_field),
      .frame_end     (end_raw),
      .frame_pending (pending_raw),
      .locked        (locked_raw),
      .crc_error     (crc_raw),
      .lock_loss     (loss_raw)
  );

  blt_rx_glue u_glue (
      .clk                  (rx_clk),
      .rst_n                (rst_n),
      .test_en              (test_en),
      .slot_tick            (slot_tick),
      .sup_state            (sup_state),
      .sup_mission          (sup_mission),
      .sup_train_start      (sup_train_start),
      .sup_go_idle          (sup_go_idle),
      .sup_restart_pulse    (sup_restart_pulse),
      .sup_failed_entered   (sup_failed_entered),
      .cfg_climb_en         (cfg_climb_en),
      .cfg_bg_en            (cfg_bg_en),
      .cfg_bg_interval      (cfg_bg_interval),
      .dfr_clock_enable     (clock_enable),
      .dfr_search_restart   (search_restart),
      .dfr_frame_good_raw   (good_raw),
      .dfr_frame_end_raw    (end_raw),
      .dfr_frame_pending_raw(pending_raw),
      .dfr_locked_raw       (locked_raw),
      .dfr_crc_error_raw    (crc_raw),
      .dfr_lock_loss_raw    (loss_raw),
      .dfr_frame_good       (),
      .dfr_frame_end        (frame_end),
      .dfr_frame_pending    (frame_pending),
      .dfr_locked           (),
      .dfr_crc_error        (),
      .dfr_lock_loss        (),
      .hcl_cmd_valid        (hcl_cmd_valid),
      .hcl_cmd_type         (hcl_cmd_type),
      .hcl_cmd_tap          (hcl_cmd_tap),
      .hcl_cmd_preset       (hcl_cmd_preset),
      .sw_cmd_valid         (sw_cmd_valid),
      .sw_cmd_type          (sw_cmd_type),
      .sw_cmd_tap           (sw_cmd_tap),
      .sw_cmd_preset        (sw_cmd_preset),
      .req_cmd_ready        (req_cmd_ready),
      .req_res_valid        (req_res_valid),
      .req_fail             (req_fail),
      .req_cmd_valid        (),
      .req_cmd_type         (),
      .req_cmd_tap          (),
      .req_cmd_preset       (),
      .hcl_cmd_ready        (),
      .sw_cmd_ready         (),
      .hcl_res_valid        (),
      .sw_res_valid         (),
      .sup_req_fail         (),
      .hcl_start            (),
      .hcl_abort            (),
      .hcl_win_start        (hcl_win_start),
      .sw_win_start         (sw_win_start),
      .eye_win_busy         (eye_win_busy),
      .eye_win_done         (eye_win_done),
      .eye_win_start        (),
      .eye_bg_mode          (),
      .hcl_win_done         (),
      .bg_win_done          ()
  );

  blt_bundle_launch u_launch (
      .clk          (rx_clk),
      .rst_n        (rst_n),
      .slot_tick    (slot_tick),
      .frame_end    (frame_end),
      .frame_pending(frame_pending),
      .req_field    (req_field),
      .sts_field    (sts_field),
      .coef         (coef),
      .coef_valid   (coef_valid),
      .mode         (mode),
      .tx_ready     (tx_ready),
      .toggle       (),
      .bundle       (),
      .launch       ()
  );

  // QUIET TIME SEEN BY THE LAUNCH
  // This counts exactly as the launch's quiet_q. The row changes the launch
  // only while quiet_q is at 36, so the assertion proves the row equivalent.
  reg [5:0] quiet;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 6'd0;
    end else if (frame_end || !frame_pending) begin
      quiet <= 6'd0;
    end else if (quiet != 6'd36) begin
      quiet <= quiet + 6'd1;
    end
  end

  always @* if (rst_n) assert (quiet < 6'd36);

endmodule
