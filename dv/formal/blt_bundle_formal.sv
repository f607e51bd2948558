// Both clocks: a capture samples settled bundle data.
module blt_bundle_formal (
    input wire       step,
    input wire       rx_tick,
    input wire       tx_tick,
    input wire       rx_rst_n_pin,
    input wire       tx_rst_n_pin,
    input wire       launch_request,
    input wire       load_flag,
    input wire [1:0] coef_tag
);

  localparam integer SLIP = 2;  // rising edges one clock may run ahead of the other
  localparam integer RESET_EDGES = 4;  // shortest reset pulse, in edges of both clocks
  localparam integer LOAD_BIT = 60;
  localparam [3:0] SPACING = 4'd12;  // launch spacing of the launch proof

  // CLOCKS
  // Every event of the proof happens at a rising edge of step. At each one
  // either clock may toggle, so the two run free with any phase. Neither gets
  // more than SLIP rising edges ahead of the other, which covers the +/-200
  // ppm offset with its cycle slips.
  reg        rx_clk;
  reg        tx_clk;
  reg        rx_rst_n;
  reg        tx_rst_n;
  reg  [3:0] lead_q;  // receive minus transmit rising edges, offset by 8
  reg        first = 1'b1;

  wire       rx_rise = rx_tick && !rx_clk;
  wire       tx_rise = tx_tick && !tx_clk;
  wire [3:0] lead = lead_q + rx_rise - tx_rise;

  always @(posedge step) begin
    first    <= 1'b0;
    rx_clk   <= rx_clk ^ rx_tick;
    tx_clk   <= tx_clk ^ tx_tick;
    rx_rst_n <= rx_rst_n_pin;
    tx_rst_n <= tx_rst_n_pin;
    lead_q   <= first ? 4'd8 : lead;
  end

  always @(posedge step) begin
    if (first) begin
      assume (!rx_rst_n_pin && !tx_rst_n_pin);
    end else begin
      assume (lead >= 8 - SLIP && lead <= 8 + SLIP);
    end
  end

  // RESET PULSES
  // Each reset pin stays low for RESET_EDGES rising edges of both clocks.
  reg [2:0] rx_reset_rx_q;
  reg [2:0] rx_reset_tx_q;
  reg [2:0] tx_reset_rx_q;
  reg [2:0] tx_reset_tx_q;

  always @(posedge step) begin
    if (first || rx_rst_n) begin
      rx_reset_rx_q <= 3'd0;
      rx_reset_tx_q <= 3'd0;
    end else begin
      if (rx_rise && rx_reset_rx_q != RESET_EDGES) rx_reset_rx_q <= rx_reset_rx_q + 3'd1;
      if (tx_rise && rx_reset_tx_q != RESET_EDGES) rx_reset_tx_q <= rx_reset_tx_q + 3'd1;
    end
    if (first || tx_rst_n) begin
      tx_reset_rx_q <= 3'd0;
      tx_reset_tx_q <= 3'd0;
    end else begin
      if (rx_rise && tx_reset_rx_q != RESET_EDGES) tx_reset_rx_q <= tx_reset_rx_q + 3'd1;
      if (tx_rise && tx_reset_tx_q != RESET_EDGES) tx_reset_tx_q <= tx_reset_tx_q + 3'd1;
    end
  end

  always @(posedge step) begin
    if (!first && !rx_rst_n && rx_rst_n_pin) begin
      assume (rx_reset_rx_q == RESET_EDGES && rx_reset_tx_q == RESET_EDGES);
    end
    if (!first && !tx_rst_n && tx_rst_n_pin) begin
      assume (tx_reset_rx_q == RESET_EDGES && tx_reset_tx_q == RESET_EDGES);
    end
  end

  // RECEIVE SIDE
  // The launch is replaced by what its own proof shows of it: the toggle and
  // the bundle change together, launches are at least SPACING cycles apart,
  // a reset clears the toggle and allows a launch at once, and the bundle data
  // registers keep their value through it. The crossing only stores the
  // bundle, so two coefficient bits and the load flag are enough to show a
  // torn one, and the other fields are held at 0.
  wire        rx_rst_sync_n;
  wire        tx_rst_sync_n;
  reg         toggle;
  reg  [ 3:0] since_q;
  reg  [ 2:0] launched_data_q;

  wire        launch_now = launch_request && (since_q == SPACING);
  wire [62:0] bundle = {2'd0, launched_data_q[2], 26'd0, launched_data_q[1:0], 32'd0};

  always @(posedge rx_clk or negedge rx_rst_sync_n) begin
    if (!rx_rst_sync_n) begin
      toggle  <= 1'b0;
      since_q <= SPACING;
    end else begin
      toggle <= toggle ^ launch_now;
      if (launch_now) begin
        since_q <= 4'd1;
      end else if (since_q != SPACING) begin
        since_q <= since_q + 4'd1;
      end
    end
  end

  always @(posedge rx_clk) begin
    if (rx_rst_sync_n && launch_now) begin
      launched_data_q <= {load_flag, coef_tag};
    end
  end

  // CROSSING AS WIRED IN THE TOP LEVEL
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

  blt_bundle_capture u_capture (
      .clk     (tx_clk),
      .rst_n   (tx_rst_sync_n),
      .rx_rst_n(rx_rst_n),
      .toggle  (toggle),
      .bundle  (bundle),
      .cap_req (),
      .cap_sts (),
      .cap_mode(),
      .drv_coef(),
      .drv_load(),
      .tx_ready()
  );

  // BUNDLE AT THE LAST TWO TRANSMIT EDGES
  // Only the load flag and the coefficient bits change from one launch to
  // the next, the rest keeps the 0 of every launch.
  wire [2:0] bundle_varying = {bundle[LOAD_BIT], bundle[33:32]};
  reg  [2:0] bundle_edge1_q;
  reg  [2:0] bundle_edge2_q;

  always @(posedge step) begin
    if (tx_rise) begin
      bundle_edge1_q <= bundle_varying;
      bundle_edge2_q <= bundle_edge1_q;
    end
  end

  // PROPERTIES
  // A capture samples a bundle that has not changed for two transmit edges.
  always @(posedge step) begin
    if (!first && tx_rise && tx_rst_sync_n && u_capture.capture) begin
      assert (bundle_varying == bundle_edge1_q && bundle_varying == bundle_edge2_q);
    end
  end

endmodule

// Launch side alone: what the crossing proof takes of it.
module blt_bundle_launch_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        slot_tick,
    input wire        frame_end,
    input wire        frame_pending,
    input wire [15:0] req_field,
    input wire [15:0] sts_field,
    input wire [27:0] coef,
    input wire        coef_valid,
    input wire [ 1:0] mode,
    input wire        tx_ready
);

  localparam [3:0] SPACING = 4'd12;

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // The slot tick and the frame end come from registers of the receive domain,
  // so both are low while it is in reset.
  always @* if (!rst_n) assume (!slot_tick && !frame_end);

  // LAUNCH
  wire        toggle;
  wire [62:0] bundle;
  wire        launch;

  blt_bundle_launch u_launch (
      .clk          (clk),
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
      .toggle       (toggle),
      .bundle       (bundle),
      .launch       (launch)
  );

  // CYCLES SINCE THE LAST LAUNCH
  reg        toggle_q;
  reg        rst_n_q;
  reg [62:0] bundle_q;
  reg [ 3:0] since_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= SPACING;
    end else if (launch) begin
      since_q <= 4'd1;
    end else if (since_q != SPACING) begin
      since_q <= since_q + 4'd1;
    end
  end

  always @(posedge clk) begin
    toggle_q <= toggle;
    rst_n_q  <= rst_n;
    bundle_q <= bundle;
  end

  // PROPERTIES
  // A launch at the edge just before a reset changes the bundle, and the reset
  // then clears the toggle, which the crossing proof allows.
  always @* begin
    if (!first) begin
      if (!rst_n) begin
        assert (!toggle);
        if (!rst_n_q) assert (bundle == bundle_q);
      end else begin
        // the toggle and the bundle change together, at a launch
        assert ((toggle != toggle_q) == launch);
        if (!launch) assert (bundle == bundle_q);

        // launches a slot apart
        if (launch) assert (since_q == SPACING);
      end
    end
  end

endmodule

// Transmit side alone, on the transmit clock: the driver takes each load
// once, whole and in order, and in time. The crossing only stores the bundle
// and compares coefficients for equality, so two coefficient bits give enough
// distinct values to show a lost or repeated load.
module blt_bundle_capture_formal #(
    parameter CHECK = 0  // 0 both properties, 1 order, 2 delivery
) (
    input wire       clk,
    input wire       tx_rst_n,
    input wire       rx_rst_n,
    input wire       launch_request,
    input wire       launch_late,
    input wire       load_flag,
    input wire [1:0] coef_tag
);

  localparam [3:0] SPACING = 4'd10;  // 12 receive cycles, less two for phase and slips
  localparam integer RESET_CYCLES = 4;
  localparam integer DELIVERY_EDGES = 10;

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!tx_rst_n && !rx_rst_n);

  // RESET PULSES
  reg [2:0] rx_low_q;
  reg [2:0] tx_low_q;
  reg       rx_rst_n_q;
  reg       tx_rst_n_q;

  always @(posedge clk) begin
    rx_rst_n_q <= rx_rst_n;
    tx_rst_n_q <= tx_rst_n;
    rx_low_q   <= (first || rx_rst_n) ? 3'd0 : (rx_low_q == RESET_CYCLES) ? rx_low_q : rx_low_q + 3'd1;
    tx_low_q   <= (first || tx_rst_n) ? 3'd0 : (tx_low_q == RESET_CYCLES) ? tx_low_q : tx_low_q + 3'd1;
  end

  always @* begin
    if (!first && !rx_rst_n_q && rx_rst_n) assume (rx_low_q == RESET_CYCLES);
    if (!first && !tx_rst_n_q && tx_rst_n) assume (tx_low_q == RESET_CYCLES);
  end

  // RECEIVE SIDE AS SEEN AT THE TRANSMIT EDGES
  // A launch changes the bundle and flips the toggle, which the first
  // synchronizer stage may take one cycle late. Launches are SPACING cycles
  // apart, none while the receive reset pin is low or in the cycle after it
  // rises. The reset clears the toggle, which may also be taken one cycle
  // late or cut a pending flip short, and keeps the bundle data.
  reg  [ 3:0] since_q;
  reg         toggle_q;
  reg         flip_pending_q;
  reg  [ 2:0] launched_data_q;

  wire        launch_now = launch_request && rx_rst_n && rx_rst_n_q && (since_q == SPACING);
  wire [62:0] bundle = {2'd0, launched_data_q[2], 26'd0, launched_data_q[1:0], 32'd0};

  always @(posedge clk) begin
    if (first || !rx_rst_n) begin
      since_q        <= SPACING;
      toggle_q       <= (!first && rx_rst_n_q && launch_late) ? toggle_q : 1'b0;
      flip_pending_q <= 1'b0;
    end else begin
      if (launch_now) begin
        since_q <= 4'd1;
      end else if (since_q != SPACING) begin
        since_q <= since_q + 4'd1;
      end
      flip_pending_q <= launch_now && launch_late;
      toggle_q       <= toggle_q ^ (launch_now && !launch_late) ^ flip_pending_q;
    end
    if (launch_now) begin
      launched_data_q <= {load_flag, coef_tag};
    end
  end

  // CAPTURE
  wire        tx_rst_sync_n;
  wire [27:0] drv_coef;

  blt_reset_sync u_tx_reset_sync (
      .clk      (clk),
      .rst_n_in (tx_rst_n),
      .rst_n_out(tx_rst_sync_n)
  );

  blt_bundle_capture u_capture (
      .clk     (clk),
      .rst_n   (tx_rst_sync_n),
      .rx_rst_n(rx_rst_n),
      .toggle  (toggle_q),
      .bundle  (bundle),
      .cap_req (),
      .cap_sts (),
      .cap_mode(),
      .drv_coef(drv_coef),
      .drv_load(),
      .tx_ready()
  );

  // LAUNCHED LOADS
  reg  [1:0] newest_q;
  reg        newest_live_q;
  reg  [1:0] older_q;
  reg        older_live_q;
  reg  [2:0] drv_sig_q;
  reg  [3:0] age_q;
  reg        tracked_q;
  reg  [1:0] tx_up_q;  // cycles out of transmit reset, saturating at 3

  wire [2:0] drv_sig = {drv_coef[27:2] == 26'd0, drv_coef[1:0]};
  wire       load_launched = launch_now && load_flag;
  wire       driver_moved = (drv_sig != drv_sig_q) && tx_rst_n && tx_rst_sync_n;
  wire       to_newest = driver_moved && newest_live_q && (drv_sig == {1'b1, newest_q});
  wire       to_older = driver_moved && older_live_q && (drv_sig == {1'b1, older_q});
  wire       disturbed = !rx_rst_n || !tx_rst_n;

  always @(posedge clk) begin
    drv_sig_q <= drv_sig;
    tx_up_q   <= !tx_rst_sync_n ? 2'd0 : (tx_up_q == 2'd3) ? tx_up_q : tx_up_q + 2'd1;
    if (first) begin
      newest_live_q <= 1'b0;
      older_live_q  <= 1'b0;
      tracked_q     <= 1'b0;
      age_q         <= 4'd0;
    end else if (load_launched) begin
      newest_q      <= coef_tag;
      newest_live_q <= 1'b1;
      older_q       <= newest_q;
      older_live_q  <= newest_live_q && !to_newest;
      tracked_q     <= (tx_up_q == 2'd3) && !disturbed;
      age_q         <= 4'd0;
    end else begin
      if (to_newest) begin
        newest_live_q <= 1'b0;
        older_live_q  <= 1'b0;
      end else if (to_older) begin
        older_live_q <= 1'b0;
      end
      if (disturbed || launch_now) begin
        tracked_q <= 1'b0;
      end else if (age_q != 4'd15) begin
        age_q <= age_q + 4'd1;
      end
    end
  end

  // PROPERTIES
  always @* begin
    if (!first) begin
      // the driver takes only a launched load, whole, once and in order
      if (CHECK == 0 || CHECK == 1) begin
        if (driver_moved) assert (to_newest || to_older);
      end

      // an undisturbed load reaches the driver unless a later launch came first
      if (CHECK == 0 || CHECK == 2) begin
        if (tracked_q && age_q == DELIVERY_EDGES && !disturbed)
          assert (drv_sig == {1'b1, newest_q});
      end
    end
  end

endmodule
