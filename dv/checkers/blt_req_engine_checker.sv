module blt_req_engine_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_good,
    input logic [15:0] rx_sts_field,
    input logic        start_init,
    input logic        start_blind,
    input logic        go_idle,
    input logic        cmd_valid,
    input logic [ 1:0] cmd_type,
    input logic [ 1:0] cmd_tap,
    input logic        cmd_ready,
    input logic        res_valid,
    input logic [ 2:0] res_code,
    input logic [15:0] tx_req_field,
    input logic [ 2:0] state,
    input logic        busy,
    input logic        fail,
    input logic        timeout_pulse,
    input logic        retry_pulse,
    input logic        handshake_pulse,
    input logic [ 3:0] cfg_req_retries
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_BLIND = 3'd1;
  localparam logic [2:0] ST_INIT = 3'd2;
  localparam logic [2:0] ST_READY = 3'd3;
  localparam logic [2:0] ST_SEND = 3'd4;
  localparam logic [2:0] ST_HOLD = 3'd5;
  localparam logic [2:0] RES_FAILED = 3'd4;
  localparam logic [1:0] CMD_PRESET = 2'd3;

  // REQUEST FIELD DECODE
  logic [3:0] tap_active;
  logic       reserved_level;
  logic [2:0] active_count;

  always_comb begin
    reserved_level = 1'b0;
    for (int tap = 0; tap < 4; tap++) begin
      tap_active[tap] = tx_req_field[2*tap+:2] != 2'b00;
      if (tx_req_field[2*tap+:2] == 2'b11) reserved_level = 1'b1;
    end
    active_count = 3'(tap_active[0]) + 3'(tap_active[1]) + 3'(tap_active[2]) + 3'(tap_active[3]) +
        3'(tx_req_field[8]);
  end

  wire accept = cmd_valid && cmd_ready;
  wire control = start_init || start_blind || go_idle;

  // ONE REQUEST OUTSTANDING
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) active_count <= 3'd1);

  a_no_reserved_level :
  assert property (@(posedge clk) disable iff (!rst_n) !reserved_level && tx_req_field[15:11] == 5'd0);

  a_preset_index_only_with_preset :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_req_field[8] |-> tx_req_field[10:9] == 2'd0);

  a_no_command_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> !busy);

  a_accept_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !control |=> busy);

  a_request_only_in_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_count != 3'd0 |-> state == ST_SEND || state == 3'd1);

  // A retry keeps the same level going out, so no new edge is made.
  a_level_steady_in_send :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_SEND && $past(
      state
  ) == ST_SEND |-> tx_req_field == $past(
      tx_req_field
  ));

  // RELEASE OF THE LAST REQUEST
  // A request is released by a good frame that comes while hold goes out and
  // reports not updated for its tap, or for all four after a preset or a reset.
  logic [15:0] field_q;
  logic released_q;
  logic all_taps_q;
  logic [1:0] last_tap_q;
  logic outstanding_q;
  logic [1:0] edge_tap;

  wire holding = tx_req_field == 16'h0000;
  wire request_edge = field_q == 16'h0000 && !holding;
  wire release_seen = frame_good && holding &&
      (all_taps_q ? rx_sts_field[7:0] == 8'h00 : rx_sts_field[2*last_tap_q+:2] == 2'b00);

  always_comb begin
    edge_tap = 2'd0;
    for (int tap = 1; tap < 4; tap++) if (tap_active[tap]) edge_tap = 2'(tap);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q       <= 16'h0000;
      released_q    <= 1'b0;
      all_taps_q    <= 1'b1;
      last_tap_q    <= 2'd0;
      outstanding_q <= 1'b0;
    end else begin
      field_q <= tx_req_field;
      if (request_edge) begin
        released_q <= 1'b0;
        all_taps_q <= tx_req_field[8];
        last_tap_q <= edge_tap;
      end else if (release_seen) begin
        released_q <= 1'b1;
      end
      outstanding_q <= (outstanding_q && !res_valid) || accept;
    end
  end

  a_level_through_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      holding || field_q == 16'h0000 || tx_req_field == field_q);

  a_edge_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_edge |-> released_q || (state == ST_BLIND && tx_req_field[8]));

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !outstanding_q || res_valid);

  a_result_for_command :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> outstanding_q);

  // RESULTS
  a_result_ends_command :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !busy);

  a_reply_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_code != RES_FAILED |-> $past(
      state
  ) == ST_HOLD);

  a_reply_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_code != RES_FAILED |-> state == ST_READY || state == ST_IDLE);

  a_handshake_with_reply :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake_pulse |-> res_valid && res_code != RES_FAILED);

  // TIMER EXPIRIES
  // A counted expiry re-arms its wait or fails the request. An
  // expiry in the cycle that ends its wait is not counted.
  logic command_preset_q;
  logic [1:0] command_tap_q;
  logic [2:0] last_state_q;
  logic last_control_q;
  logic [3:0] last_retries_q;
  logic [4:0] retry_count_q;

  wire [1:0] command_status = rx_sts_field[2*command_tap_q+:2];
  wire all_not_updated = rx_sts_field[7:0] == 8'h00;
  wire all_answered = rx_sts_field[1:0] != 2'b00 && rx_sts_field[3:2] != 2'b00 &&
      rx_sts_field[5:4] != 2'b00 && rx_sts_field[7:6] != 2'b00;
  wire answers = command_preset_q ? all_answered : command_status != 2'b00;
  wire releases = command_preset_q ? all_not_updated : command_status == 2'b00;
  wire wait_ends = frame_good && (state == ST_INIT && all_not_updated ||
      state == ST_SEND && answers || state == ST_HOLD && releases);

  // A pulse reports the cycle before it, so it belongs to the wait of the last
  // state and is counted against the last cycle's retry limit.
  wire in_wait = state == ST_INIT || state == ST_SEND || state == ST_HOLD;
  wire same_wait = state == last_state_q && !last_control_q;
  wire [4:0] retries_before = same_wait ? retry_count_q : 5'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_preset_q <= 1'b0;
      command_tap_q    <= 2'd0;
      last_state_q     <= ST_IDLE;
      last_control_q   <= 1'b0;
      last_retries_q   <= 4'd0;
      retry_count_q    <= 5'd0;
    end else begin
      if (accept) begin
        command_preset_q <= cmd_type == CMD_PRESET;
        command_tap_q    <= cmd_tap;
      end
      last_state_q   <= state;
      last_control_q <= control;
      last_retries_q <= cfg_req_retries;
      retry_count_q  <= retries_before + 5'(retry_pulse);
    end
  end

  a_expiry_takes_effect :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_pulse |-> retry_pulse || fail);

  a_retry_same_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_pulse |-> timeout_pulse && same_wait && in_wait);

  a_retry_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_pulse |-> retries_before < 5'(last_retries_q));

  a_wait_end_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_ends |=> !timeout_pulse && !retry_pulse);

  a_fail_reported :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> state == ST_IDLE);

  // The initial hold outlasts the round trip, so no reply reaches ready.
  a_quiet_partner_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) frame_good && state == ST_READY && $past(
      state
  ) == ST_READY |-> rx_sts_field[7:0] == 8'h00);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_ready, res_valid, busy, fail, state, tx_req_field}
  ));

endmodule

bind blt_req_engine blt_req_engine_checker u_blt_req_engine_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_good     (frame_good),
    .rx_sts_field   (rx_sts_field),
    .start_init     (start_init),
    .start_blind    (start_blind),
    .go_idle        (go_idle),
    .cmd_valid      (cmd_valid),
    .cmd_type       (cmd_type),
    .cmd_tap        (cmd_tap),
    .cmd_ready      (cmd_ready),
    .res_valid      (res_valid),
    .res_code       (res_code),
    .tx_req_field   (tx_req_field),
    .state          (state),
    .busy           (busy),
    .fail           (fail),
    .timeout_pulse  (timeout_pulse),
    .retry_pulse    (retry_pulse),
    .handshake_pulse(handshake_pulse),
    .cfg_req_retries(cfg_req_retries)
);
