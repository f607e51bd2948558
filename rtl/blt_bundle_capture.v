// Transmit side of the bundle crossing and the driver coefficient registers.
module blt_bundle_capture (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rx_rst_n,
    input  wire        toggle,
    input  wire [62:0] bundle,
    output wire [15:0] cap_req,
    output wire [15:0] cap_sts,
    output wire [ 1:0] cap_mode,
    output wire [27:0] drv_coef,
    output wire        drv_load,
    output wire        tx_ready
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SYNCHRONIZERS
  wire toggle_sync;
  wire receive_running;
  wire receive_held;

  blt_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (toggle),
      .q    (toggle_sync)
  );

  blt_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_receive_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n),
      .q    (receive_running)
  );

  assign receive_held = ~receive_running;

  // TOGGLE EDGE
  // Captures wait until the edge flop holds a synchronized value, three cycles
  // after a transmit reset. A toggle left at 1 would otherwise look like an
  // edge while a new launch may be moving the data. The receive side resends
  // the bundle once it sees transmit ready.
  localparam integer WARMUP_CYCLES = 3;

  reg  [WARMUP_CYCLES-1:0] warmup_q;
  reg                      toggle_seen_q;
  wire                     capture;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warmup_q      <= {WARMUP_CYCLES{1'b0}};
      toggle_seen_q <= 1'b0;
    end else begin
      warmup_q      <= {warmup_q[WARMUP_CYCLES-2:0], 1'b1};
      toggle_seen_q <= toggle_sync;
    end
  end

  assign capture = (toggle_sync ^ toggle_seen_q) & warmup_q[WARMUP_CYCLES-1] & receive_running;

  // CAPTURED BUNDLE
  reg [   FIELD_W-1:0] req_q;
  reg [   FIELD_W-1:0] sts_q;
  reg [    MODE_W-1:0] mode_q;
  reg [COEF_BUS_W-1:0] coef_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q  <= {FIELD_W{1'b0}};
      sts_q  <= {FIELD_W{1'b0}};
      mode_q <= MODE_IDLE;
      coef_q <= {COEF_BUS_W{1'b0}};
    end else if (receive_held) begin
      req_q  <= {FIELD_W{1'b0}};
      sts_q  <= {FIELD_W{1'b0}};
      mode_q <= MODE_IDLE;
      coef_q <= {COEF_BUS_W{1'b0}};
    end else if (capture) begin
      req_q  <= bundle[BDL_REQ_LSB+:FIELD_W];
      sts_q  <= bundle[BDL_STS_LSB+:FIELD_W];
      mode_q <= bundle[BDL_MODE_LSB+:MODE_W];
      coef_q <= bundle[BDL_COEF_LSB+:COEF_BUS_W];
    end
  end

  // DRIVER LOAD
  // Stage 0 is the captured load flag. The receive level clears every stage,
  // so the driver takes either the old or the new coefficients whole.
  reg     [DRV_LOAD_DELAY-1:0] pending_q;
  reg     [    COEF_BUS_W-1:0] drv_coef_q;
  reg                          drv_load_q;
  wire                         load_now;
  integer                      stage;

  assign load_now = pending_q[DRV_LOAD_DELAY-1] & receive_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= {DRV_LOAD_DELAY{1'b0}};
      drv_coef_q <= PRESET0_INIT;
      drv_load_q <= 1'b0;
    end else begin
      pending_q[0] <= capture & bundle[BDL_LOAD_BIT];
      for (stage = 1; stage < DRV_LOAD_DELAY; stage = stage + 1) begin
        pending_q[stage] <= pending_q[stage-1] & receive_running;
      end

      // A reload of the values already held gives no strobe.
      drv_load_q <= load_now & (coef_q != drv_coef_q);
      if (load_now) begin
        drv_coef_q <= coef_q;
      end
    end
  end

  // TRANSMIT READY
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign cap_req  = req_q;
  assign cap_sts  = sts_q;
  assign cap_mode = mode_q;
  assign drv_coef = drv_coef_q;
  assign drv_load = drv_load_q;
  assign tx_ready = ready_q;

endmodule
