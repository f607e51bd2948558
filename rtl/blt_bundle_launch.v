// Receive side of the bundle crossing.
module blt_bundle_launch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        slot_tick,
    input  wire        frame_end,
    input  wire        frame_pending,
    input  wire [15:0] req_field,
    input  wire [15:0] sts_field,
    input  wire [27:0] coef,
    input  wire        coef_valid,
    input  wire [ 1:0] mode,
    input  wire        tx_ready,
    output wire        toggle,
    output wire [62:0] bundle,
    output wire        launch
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SPACING_W = 4;
  localparam integer FRAME_DELAY = LAUNCH_DELAY - 1;
  localparam [SPACING_W-1:0] SPACING_FULL = SLOT_CYCLES[SPACING_W-1:0];

  // FRAME-DRIVEN REQUEST
  // The launch is decided two cycles after the frame end, so the toggle and
  // the bundle change three cycles after it.
  reg [FRAME_DELAY-1:0] frame_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_delay_q <= {FRAME_DELAY{1'b0}};
    end else begin
      frame_delay_q <= {frame_delay_q[FRAME_DELAY-2:0], frame_end};
    end
  end

  // LAUNCH SPACING
  // A request that comes less than one slot after the last launch is dropped.
  // The bundle always carries the whole state, so the next one makes up for it.
  reg  [SPACING_W-1:0] since_q;
  wire                 spacing_met;
  wire                 frame_request;
  wire                 slot_request;
  wire                 launch_now;

  assign spacing_met   = (since_q == SPACING_FULL);
  assign frame_request = frame_delay_q[FRAME_DELAY-1];
  assign slot_request  = slot_tick & ~frame_pending;
  assign launch_now    = (frame_request | slot_request) & spacing_met;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= SPACING_FULL;
    end else if (launch_now) begin
      since_q <= {{(SPACING_W - 1) {1'b0}}, 1'b1};
    end else if (!spacing_met) begin
      since_q <= since_q + 1'b1;
    end
  end

  // LOAD FLAG
  // The last launched coefficients are control state, so after a receive
  // reset the invalid coefficients (read 0) launch without the flag.
  reg  [COEF_BUS_W-1:0] last_coef_q;
  reg                   last_valid_q;
  reg                   resend_q;
  wire                  load_flag;

  assign load_flag = coef_valid & ((coef != last_coef_q) | ~last_valid_q | resend_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_coef_q  <= {COEF_BUS_W{1'b0}};
      last_valid_q <= 1'b0;
      resend_q     <= 1'b0;
    end else begin
      if (launch_now) begin
        last_coef_q  <= coef;
        last_valid_q <= coef_valid;
      end

      if (!tx_ready) begin
        resend_q <= 1'b1;
      end else if (launch_now) begin
        resend_q <= 1'b0;
      end
    end
  end

  // BUNDLE AND TOGGLE
  // The data registers are not reset, so a receive reset never moves data
  // that the transmit side may be sampling.
  reg [BUNDLE_W-1:0] bundle_q;
  reg                toggle_q;
  reg                launch_q;

  always @(posedge clk) begin
    if (launch_now) begin
      bundle_q <= {mode, load_flag, coef, sts_field, req_field};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_q <= 1'b0;
      launch_q <= 1'b0;
    end else begin
      toggle_q <= toggle_q ^ launch_now;
      launch_q <= launch_now;
    end
  end

  assign toggle = toggle_q;
  assign bundle = bundle_q;
  assign launch = launch_q;

endmodule
