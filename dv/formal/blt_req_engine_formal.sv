module blt_req_engine_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        slot_tick,
    input wire        frame_good,
    input wire [15:0] rx_sts_field,
    input wire        start_init,
    input wire        start_blind,
    input wire        go_idle,
    input wire        cmd_valid,
    input wire [ 1:0] cmd_type,
    input wire [ 1:0] cmd_tap,
    input wire [ 1:0] cmd_preset,
    input wire [15:0] cfg_req_timeout,
    input wire [ 3:0] cfg_req_retries,
    input wire [ 7:0] cfg_hold_min,
    input wire [ 7:0] cfg_blind_slots,
    input wire [ 3:0] lock_mask
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_BLIND = 3'd1;
  localparam [2:0] ST_INIT = 3'd2;
  localparam [2:0] ST_SEND = 3'd4;
  localparam [2:0] ST_HOLD = 3'd5;
  localparam [1:0] CMD_PRESET = 2'd3;

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // ENGINE
  wire        cmd_ready;
  wire        res_valid;
  wire [15:0] tx_req_field;
  wire [ 2:0] state;
  wire        fail;
  wire        timeout_pulse;
  wire        retry_pulse;

  blt_req_engine u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_tick      (slot_tick),
      .frame_good     (frame_good),
      .rx_sts_field   (rx_sts_field),
      .start_init     (start_init),
      .start_blind    (start_blind),
      .go_idle        (go_idle),
      .cmd_valid      (cmd_valid),
      .cmd_type       (cmd_type),
      .cmd_tap        (cmd_tap),
      .cmd_preset     (cmd_preset),
      .cmd_ready      (cmd_ready),
      .res_valid      (res_valid),
      .res_code       (),
      .tx_req_field   (tx_req_field),
      .state          (state),
      .init_done      (),
      .busy           (),
      .fail           (fail),
      .timeout_pulse  (timeout_pulse),
      .retry_pulse    (retry_pulse),
      .handshake_pulse(),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_req_retries(cfg_req_retries),
      .cfg_hold_min   (cfg_hold_min),
      .cfg_blind_slots(cfg_blind_slots),
      .lock_mask      (lock_mask)
  );

  // REQUEST FIELD DECODE
  wire [3:0] tap_active;
  wire [3:0] tap_reserved;

  genvar tap;
  generate
    for (tap = 0; tap < 4; tap = tap + 1) begin : g_decode
      assign tap_active[tap]   = (tx_req_field[2*tap+:2] != 2'b00);
      assign tap_reserved[tap] = (tx_req_field[2*tap+:2] == 2'b11);
    end
  endgenerate

  wire preset_active = tx_req_field[8];
  wire [2:0] active_count = tap_active[0] + tap_active[1] + tap_active[2] + tap_active[3] +
      preset_active;
  wire holding = (tx_req_field == 16'h0000);

  // LAST REQUEST AND ITS RELEASE
  // A request is released by a good frame that arrives while hold goes out and
  // reports not updated for the requested tap, or for all four after a preset
  // or a reset.
  reg [15:0] field_q;
  reg released_q;
  reg all_taps_q;
  reg [1:0] tap_q;
  reg outstanding_q;

  wire request_edge = (field_q == 16'h0000) && !holding;
  wire [1:0] tap_status = rx_sts_field[2*tap_q+:2];
  wire        release_seen = frame_good && holding &&
      (all_taps_q ? (rx_sts_field[7:0] == 8'h00) : (tap_status == 2'b00));
  wire accept = cmd_valid && cmd_ready;

  reg [1:0] edge_tap;

  always @* begin
    edge_tap = 2'd0;
    if (tap_active[1]) edge_tap = 2'd1;
    if (tap_active[2]) edge_tap = 2'd2;
    if (tap_active[3]) edge_tap = 2'd3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q       <= 16'h0000;
      released_q    <= 1'b0;
      all_taps_q    <= 1'b1;
      tap_q         <= 2'd0;
      outstanding_q <= 1'b0;
    end else begin
      field_q <= tx_req_field;
      if (request_edge) begin
        released_q <= 1'b0;
        all_taps_q <= preset_active;
        tap_q      <= edge_tap;
      end else if (release_seen) begin
        released_q <= 1'b1;
      end
      outstanding_q <= (outstanding_q && !res_valid) || accept;
    end
  end

  // END OF A WAIT
  // Init has no timer during its initial hold, so its end needs no slot count
  // here.
  reg command_preset_q;
  reg [1:0] command_tap_q;

  wire [1:0] command_status = rx_sts_field[2*command_tap_q+:2];
  wire all_not_updated = (rx_sts_field[7:0] == 8'h00);
  wire all_answered = (rx_sts_field[1:0] != 2'b00) && (rx_sts_field[3:2] != 2'b00) &&
      (rx_sts_field[5:4] != 2'b00) && (rx_sts_field[7:6] != 2'b00);
  wire answers = command_preset_q ? all_answered : (command_status != 2'b00);
  wire releases = command_preset_q ? all_not_updated : (command_status == 2'b00);
  wire wait_ends = frame_good && (((state == ST_INIT) && all_not_updated) ||
      ((state == ST_SEND) && answers) || ((state == ST_HOLD) && releases));

  // RETRIES IN ONE WAIT
  // A pulse reports the cycle before it, so it belongs to the wait of the last
  // state and is counted against the last cycle's retry limit.
  reg [2:0] last_state_q;
  reg last_control_q;
  reg [3:0] last_retries_q;
  reg [4:0] retry_count_q;
  reg wait_ended_q;

  wire control = start_init || start_blind || go_idle;
  wire in_wait = (state == ST_INIT) || (state == ST_SEND) || (state == ST_HOLD);
  wire same_wait = (state == last_state_q) && !last_control_q;
  wire [4:0] retries_before = same_wait ? retry_count_q : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_preset_q <= 1'b0;
      command_tap_q    <= 2'd0;
      last_state_q     <= ST_IDLE;
      last_control_q   <= 1'b0;
      last_retries_q   <= 4'd0;
      retry_count_q    <= 5'd0;
      wait_ended_q     <= 1'b0;
    end else begin
      if (accept) begin
        command_preset_q <= (cmd_type == CMD_PRESET);
        command_tap_q    <= cmd_tap;
      end
      last_state_q   <= state;
      last_control_q <= control;
      last_retries_q <= cfg_req_retries;
      retry_count_q  <= retries_before + {4'd0, retry_pulse};
      wait_ended_q   <= wait_ends;
    end
  end

  // PROPERTIES
  always @* begin
    if (rst_n && !first) begin
      // one request level at a time, no reserved code
      assert (active_count <= 3'd1);
      assert (tap_reserved == 4'b0000 && tx_req_field[15:11] == 5'd0);
      assert (preset_active || tx_req_field[10:9] == 2'd0);

      // a level changes only through hold
      assert (holding || field_q == 16'h0000 || tx_req_field == field_q);

      // an edge only from a released hold, except the blind preset
      if (request_edge) assert (released_q || (state == ST_BLIND && preset_active));

      // one command outstanding, each ended by exactly one result
      if (accept) assert (!outstanding_q || res_valid);
      if (res_valid) assert (outstanding_q);

      // a counted expiry re-arms its wait or fails the request
      if (timeout_pulse) assert (retry_pulse || fail);
      if (retry_pulse) assert (timeout_pulse && same_wait && in_wait);
      if (retry_pulse) assert (retries_before < {1'b0, last_retries_q});

      // the end of a wait wins over its timer
      if (wait_ended_q) assert (!timeout_pulse && !retry_pulse);
    end
  end

endmodule
