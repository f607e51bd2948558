module blt_cover #(
  parameter BG_MONITOR = 1,
  parameter CM2_SEARCH = 1
) (
  input wire        rx_clk,
  input wire        rx_rst_n,
  input wire        tx_clk,
  input wire        tx_rst_n,
  input wire        dfr_locked,
  input wire [6:0]  dfr_offset,
  input wire        dfr_frame_good,
  input wire        dfr_crc_error,
  input wire [15:0] dfr_rx_req_field,
  input wire [27:0] rsp_coef,
  input wire [7:0]  rsp_tap_status,
  input wire [27:0] cfg_tap_min,
  input wire [27:0] cfg_tap_max,
  input wire        req_busy,
  input wire        req_timeout_pulse,
  input wire        req_retry_pulse,
  input wire        sup_restart_pulse,
  input wire [2:0]  sup_last_cause,
  input wire        sup_train_start,
  input wire        sup_train_blind,
  input wire        eye_win_done,
  input wire [7:0]  eye_min_height,
  input wire [23:0] eye_closed_fig,
  input wire [1:0]  cap_mode,
  input wire        rsp_fallback
);

  `include "blt_fields.vh"
  `include "blt_states.vh"

  localparam int OFFSETS = 112;

  // MARKER OFFSET AT LOCK

  logic locked_q = 1'b0;

  always @(posedge rx_clk) locked_q <= rx_rst_n && dfr_locked;

  wire lock_rise = rx_rst_n && dfr_locked && !locked_q;

  // Covergroups keep one bin per value, where a cover property in a generate
  // loop would be merged into one point by the coverage tool.
  covergroup marker_cg @(posedge rx_clk iff lock_rise);
    offset : coverpoint dfr_offset {bins at[] = {[0 : OFFSETS - 1]};}
  endgroup

  marker_cg marker_cov = new();

  // PARTNER REQUESTS AND OUR REPLIES

  // The request level of a tap is taken from the last good frame, and a reply is
  // a change of that tap's status away from not updated.
  logic [15:0] request_q = '0;
  logic [7:0]  status_q = '0;

  always @(posedge rx_clk) begin
    if (!rx_rst_n) request_q <= '0;
    else if (dfr_frame_good) request_q <= dfr_rx_req_field;
    status_q <= rsp_tap_status;
  end

  wire request_preset = request_q[REQ_PRESET_BIT];
  wire request_active = request_preset || (|request_q[7:0]);

  logic [3:0] reply_upd, reply_min, reply_max, request_inc, request_dec;
  logic [3:0] at_tap_max, at_tap_min;

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      logic [1:0] current, previous;
      logic signed [6:0] value, low, high;
      current = rsp_tap_status[2*t+:2];
      previous = status_q[2*t+:2];
      value = rsp_coef[7*t+:7];
      low = cfg_tap_min[7*t+:7];
      high = cfg_tap_max[7*t+:7];
      reply_upd[t] = rx_rst_n && current == STS_UPDATED && previous != STS_UPDATED;
      reply_min[t] = rx_rst_n && current == STS_MINIMUM && previous != STS_MINIMUM;
      reply_max[t] = rx_rst_n && current == STS_MAXIMUM && previous != STS_MAXIMUM;
      request_inc[t] = !request_preset && request_q[2*t+:2] == REQ_INC;
      request_dec[t] = !request_preset && request_q[2*t+:2] == REQ_DEC;
      at_tap_max[t] = value >= high;
      at_tap_min[t] = value <= low;
    end
  end

  // A preset is always answered with updated, and an increment can never be
  // refused with minimum nor a decrement with maximum.
  c_inc_updated : cover property (@(posedge rx_clk) |(reply_upd & request_inc));
  c_inc_maximum : cover property (@(posedge rx_clk) |(reply_max & request_inc));
  c_dec_updated : cover property (@(posedge rx_clk) |(reply_upd & request_dec));
  c_dec_minimum : cover property (@(posedge rx_clk) |(reply_min & request_dec));
  c_preset_updated : cover property (@(posedge rx_clk) request_preset && (&reply_upd));

  // LIMIT REACHED

  c_max_tap_limit : cover property (@(posedge rx_clk) |(reply_max & at_tap_max));
  c_max_sum_limit : cover property (@(posedge rx_clk) |(reply_max & ~at_tap_max));
  c_min_tap_limit : cover property (@(posedge rx_clk) |(reply_min & at_tap_min));
  c_min_sum_limit : cover property (@(posedge rx_clk) |(reply_min & ~at_tap_min));

  // HANDSHAKE ERRORS

  c_crc_mid_handshake : cover property (@(posedge rx_clk)
      rx_rst_n && dfr_crc_error && (request_active || req_busy));
  c_request_timeout : cover property (@(posedge rx_clk) rx_rst_n && req_timeout_pulse);
  c_request_retry : cover property (@(posedge rx_clk) rx_rst_n && req_retry_pulse);

  // RESTART CAUSES

  logic restart_q = 1'b0;

  always @(posedge rx_clk) restart_q <= rx_rst_n && sup_restart_pulse;

  covergroup restart_cg @(posedge rx_clk iff (rx_rst_n && restart_q));
    cause : coverpoint sup_last_cause {
      bins req_fail = {CAUSE_REQ_FAIL};
      bins no_lock = {CAUSE_NO_LOCK};
      bins lock_loss = {CAUSE_LOCK_LOSS};
      bins timer = {CAUSE_TIMER};
      bins software = {CAUSE_SOFTWARE};
      bins tx_reset = {CAUSE_TX_RESET};
      bins partner = {CAUSE_PARTNER};
    }
  endgroup

  restart_cg restart_cov = new();

  c_blind_recovery : cover property (@(posedge rx_clk)
      rx_rst_n && sup_train_start && sup_train_blind);

  // CLOSED EYE

  c_closed_eye : cover property (@(posedge rx_clk)
      rx_rst_n && eye_win_done && eye_min_height == 0 && eye_closed_fig != 0);

  // REDUCED BUILDS

  c_build_no_bg : cover property (@(posedge rx_clk) rx_rst_n && BG_MONITOR == 0);
  c_build_no_cm2 : cover property (@(posedge rx_clk) rx_rst_n && CM2_SEARCH == 0);

  // ONE DOMAIN IN RESET UNDER TRAFFIC

  // Each flag holds the last value seen while its own domain was out of reset.
  logic rx_traffic_q = 1'b0;
  logic tx_traffic_q = 1'b0;

  always @(posedge rx_clk) if (rx_rst_n) rx_traffic_q <= dfr_locked;
  always @(posedge tx_clk) if (tx_rst_n) tx_traffic_q <= cap_mode != MODE_IDLE;

  c_rx_reset_alone : cover property (@(posedge tx_clk)
      !rx_rst_n && tx_rst_n && rx_traffic_q && cap_mode != MODE_IDLE);
  c_tx_reset_alone : cover property (@(posedge rx_clk)
      !tx_rst_n && rx_rst_n && tx_traffic_q && dfr_locked);

  // RESPONDER FALLBACK

  c_fallback : cover property (@(posedge rx_clk) rx_rst_n && rsp_fallback);

endmodule

bind blt_top blt_cover #(
    .BG_MONITOR(BG_MONITOR),
    .CM2_SEARCH(CM2_SEARCH)
) u_blt_cover (
    .rx_clk           (rx_clk),
    .rx_rst_n         (rx_rst_n),
    .tx_clk           (tx_clk),
    .tx_rst_n         (tx_rst_n),
    .dfr_locked       (blt_dfr_locked),
    .dfr_offset       (u_deframer.offset_q),
    .dfr_frame_good   (blt_dfr_frame_good),
    .dfr_crc_error    (blt_dfr_crc_error),
    .dfr_rx_req_field (blt_dfr_rx_req_field),
    .rsp_coef         (blt_rsp_coef),
    .rsp_tap_status   (blt_rsp_tap_status),
    .cfg_tap_min      (blt_reg_cfg_tap_min),
    .cfg_tap_max      (blt_reg_cfg_tap_max),
    .req_busy         (blt_req_busy),
    .req_timeout_pulse(blt_req_timeout_pulse),
    .req_retry_pulse  (blt_req_retry_pulse),
    .sup_restart_pulse(blt_sup_restart_pulse),
    .sup_last_cause   (blt_sup_last_cause),
    .sup_train_start  (blt_sup_train_start),
    .sup_train_blind  (blt_sup_train_blind),
    .eye_win_done     (blt_eye_win_done),
    .eye_min_height   (blt_eye_min_height),
    .eye_closed_fig   (blt_eye_closed_fig),
    .cap_mode         (blt_cap_mode),
    .rsp_fallback     (blt_rsp_fallback)
);
