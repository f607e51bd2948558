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

// Launch to driver, across the two domains.
module blt_bundle_crossing_checker (
    input logic        rx_clk,
    input logic        tx_clk,
    input logic        rx_rst_n,
    input logic        tx_rst_n,
    input logic        rx_rst_sync_n,
    input logic        tx_rst_sync_n,
    input logic        rx_tx_ready,
    input logic        launch,
    input logic [62:0] bundle,
    input logic [27:0] drv_coef
);

  localparam int LOAD_BIT = 60;
  localparam int DELIVERY_EDGES = 10;

  // LAUNCHED LOADS
  // The newest launched load and the one before it, each until the driver
  // takes it. Launches write them on the receive clock and deliveries clear
  // them on the transmit clock, which never meet in the same instant because
  // a load takes several transmit cycles to cross.
  logic        [27:0] newest = '0;
  logic               newest_live = 1'b0;
  logic        [27:0] older = '0;
  logic               older_live = 1'b0;
  logic               tracked = 1'b0;  // newest load launched with transmit ready seen
  int unsigned        age = 0;  // transmit edges since then, while undisturbed
  logic        [27:0] drv_coef_q;

  wire                load_launched = launch && bundle[LOAD_BIT] && rx_rst_sync_n;
  wire                driver_moved = drv_coef != drv_coef_q && tx_rst_n && tx_rst_sync_n;
  wire                to_newest = driver_moved && newest_live && drv_coef == newest;
  wire                to_older = driver_moved && older_live && drv_coef == older;

  always @(posedge rx_clk) begin
    if (load_launched) begin
      newest      <= bundle[59:32];
      newest_live <= 1'b1;
      older       <= newest;
      older_live  <= newest_live;
      tracked     <= rx_tx_ready;
      age         <= 0;
    end else if (launch && rx_rst_sync_n) begin
      tracked <= 1'b0;
    end
  end

  always @(posedge tx_clk) begin
    drv_coef_q <= drv_coef;
    if (to_newest) begin
      newest_live <= 1'b0;
      older_live  <= 1'b0;
    end else if (to_older) begin
      older_live <= 1'b0;
    end
    if (!rx_rst_n || !tx_rst_n) begin
      tracked <= 1'b0;
    end else if (age < DELIVERY_EDGES) begin
      age <= age + 1;
    end
  end

  // The driver takes only a launched load, whole, once and in order.
  a_driver_takes_launched_load :
  assert property (@(posedge tx_clk) driver_moved |-> to_newest || to_older);

  // An undisturbed load reaches the driver unless a later launch came first.
  a_load_delivered :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_sync_n)
      tracked && age == DELIVERY_EDGES |-> drv_coef == newest);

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

bind blt_top blt_bundle_crossing_checker u_blt_bundle_crossing_checker (
    .rx_clk       (rx_clk),
    .tx_clk       (tx_clk),
    .rx_rst_n     (rx_rst_n),
    .tx_rst_n     (tx_rst_n),
    .rx_rst_sync_n(rx_rst_sync_n),
    .tx_rst_sync_n(tx_rst_sync_n),
    .rx_tx_ready  (rx_tx_ready),
    .launch       (blt_bdl_launch),
    .bundle       (blt_bdl_bundle),
    .drv_coef     (blt_cap_drv_coef)
);
