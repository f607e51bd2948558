module blt_bundle_launch_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        slot_tick,
    input logic        frame_end,
    input logic        frame_pending,
    input logic [27:0] coef,
    input logic        coef_valid,
    input logic        toggle,
    input logic [62:0] bundle,
    input logic        launch
);

  localparam int SLOT = 12;
  localparam int LAUNCH_DELAY = 3;
  localparam int LOAD_BIT = 60;

  // CYCLES SINCE THE LAST LAUNCH
  int unsigned        since_launch;
  logic               launched_once;
  logic        [27:0] last_coef;
  logic               last_valid;
  logic               valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= coef_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_launch  <= SLOT;
      launched_once <= 1'b0;
      last_coef     <= '0;
      last_valid    <= 1'b0;
    end else if (launch) begin
      since_launch  <= 1;
      launched_once <= 1'b1;
      last_coef     <= bundle[59:32];
      last_valid    <= valid_q;
    end else if (since_launch < SLOT) begin
      since_launch <= since_launch + 1;
    end
  end

  // SPACING AND TOGGLE
  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) launch |=> !launch [* SLOT - 1]);

  a_toggle_with_launch :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (toggle != $past(toggle)) == launch);

  a_bundle_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      launched_once && !launch |-> bundle === $past(
      bundle
  ));

  // LAUNCH TIMES
  a_launch_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> $past(
      frame_end, LAUNCH_DELAY
  ) || $past(
      slot_tick && !frame_pending
  ));

  a_frame_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end && !launch && since_launch >= SLOT - LAUNCH_DELAY ##1 !launch [* LAUNCH_DELAY - 1] |=> launch);

  a_slot_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_tick && !frame_pending && !launch && since_launch >= SLOT - 1 |=> launch);

  // LOAD FLAG
  a_load_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) launch && bundle[LOAD_BIT] |-> valid_q);

  a_coef_launched :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> bundle[59:32] == $past(coef));

  a_load_on_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch && valid_q && (!last_valid || bundle[59:32] != last_coef)
          |-> bundle[LOAD_BIT]);

endmodule

module blt_bundle_capture_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_rst_n,
    input logic [62:0] bundle,
    input logic [ 1:0] cap_mode,
    input logic [27:0] drv_coef,
    input logic        drv_load,
    input logic        tx_ready,
    input logic        capture,
    input logic        receive_running
);

  localparam int DRV_LOAD_DELAY = 3;
  localparam int LOAD_BIT = 60;
  localparam logic [1:0] MODE_IDLE = 2'd0;
  localparam logic [27:0] PRESET0 = {7'sd0, 7'sd40, 7'sd0, 7'sd0};

  // CAPTURE OF SETTLED DATA
  // The port value must be the same at the capture edge and at the two
  // transmit edges before it.
  a_capture_settled :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> bundle === $past(
      bundle
  ) && $past(
      bundle
  ) === $past(
      bundle, 2
  ));

  a_held_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !receive_running |=> cap_mode == MODE_IDLE);

  // DRIVER LOAD
  a_load_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture && bundle[LOAD_BIT] ##1 receive_running [* DRV_LOAD_DELAY] |=> drv_load || drv_coef == $past(
      drv_coef
  ));

  a_load_has_capture :
  assert property (@(posedge clk) disable iff (!rst_n) drv_load |-> $past(
      capture && bundle[LOAD_BIT], DRV_LOAD_DELAY + 1
  ));

  a_no_load_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) drv_load |-> $past(
      receive_running, 1
  ) && $past(
      receive_running, 2
  ) && $past(
      receive_running, 3
  ));

  a_driver_changes_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 !drv_load |-> drv_coef == $past(
      drv_coef
  ));

  // RESET VALUES
  // Checked from the second edge in reset, because a simulator that starts at
  // 0 gives the reset no falling edge before the first clock.
  logic reset_seen = 1'b0;  // also under a random initial state

  always_ff @(posedge clk) reset_seen <= !rst_n;

  a_driver_reset :
  assert property (@(posedge clk)
      !rst_n && reset_seen |-> drv_coef == PRESET0 && !drv_load && !tx_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> tx_ready);

endmodule

bind blt_bundle_launch blt_bundle_launch_checker u_blt_bundle_launch_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_tick    (slot_tick),
    .frame_end    (frame_end),
    .frame_pending(frame_pending),
    .coef         (coef),
    .coef_valid   (coef_valid),
    .toggle       (toggle),
    .bundle       (bundle),
    .launch       (launch)
);

bind blt_bundle_capture blt_bundle_capture_checker u_blt_bundle_capture_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_rst_n       (rx_rst_n),
    .bundle         (bundle),
    .cap_mode       (cap_mode),
    .drv_coef       (drv_coef),
    .drv_load       (drv_load),
    .tx_ready       (tx_ready),
    .capture        (capture),
    .receive_running(receive_running)
);
