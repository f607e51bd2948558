// Local transmit FFE responder: serves the partner's tap and preset requests.
module blt_responder (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         frame_good,
    input  wire [ 15:0] rx_req_field,
    input  wire [ 27:0] cfg_tap_min,
    input  wire [ 27:0] cfg_tap_max,
    input  wire [  8:0] cfg_sum_max,
    input  wire [111:0] cfg_presets,
    input  wire         count_enable,
    input  wire         slot_tick,
    input  wire [ 15:0] cfg_fallback_slots,
    input  wire [ 27:0] cfg_recovery,
    output wire [ 27:0] coef,
    output wire         coef_valid,
    output wire [  7:0] tap_status,
    output wire         fallback
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEVEL_W = 2 * TAPS;  // tap request levels, field [7:0]
  localparam integer SPAN = TAPS - 1;  // magnitude change before the last tap, either way
  localparam integer FLAGS = 8;  // headroom flags for -SPAN .. +SPAN + 1, a power of two
  localparam integer DELTA_W = 3;  // signed running magnitude change
  localparam integer WIDE_W = SUM_W + 2;  // sum plus offset, no overflow
  localparam [DELTA_W-1:0] SPAN_DELTA = SPAN[DELTA_W-1:0];
  localparam [WIDE_W-1:0] SPAN_WIDE = SPAN[WIDE_W-1:0];
  localparam [1:0] STS_ALL_UPDATED = STS_UPDATED;

  // REQUEST DECODE
  wire [LEVEL_W-1:0] request_level;
  wire               request_preset;
  wire [        1:0] request_pidx;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_decode
      // Code 11 is never sent and reads as hold.
      assign request_level[2*tap+:2] = (rx_req_field[2*tap+:2] == REQ_RSVD) ? REQ_HOLD :
          rx_req_field[2*tap+:2];
    end
  endgenerate

  assign request_preset = rx_req_field[REQ_PRESET_BIT];
  assign request_pidx   = rx_req_field[REQ_PIDX_LSB+:2];

  // LAST GOOD REQUEST
  reg               last_known_q;
  reg [LEVEL_W-1:0] last_level_q;
  reg               last_preset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_known_q  <= 1'b0;
      last_level_q  <= {LEVEL_W{1'b0}};
      last_preset_q <= 1'b0;
    end else if (frame_good) begin
      last_known_q  <= 1'b1;
      last_level_q  <= request_level;
      last_preset_q <= request_preset;
    end
  end

  // FALLBACK COUNT
  // Slots since the last good frame, counted in training and failed. The count
  // saturates, and the done flag keeps a fallback to one per silent spell
  // even when FALLBACK_SLOTS is written below the count.
  localparam integer FALLBACK_W = 16;

  reg  [FALLBACK_W-1:0] fallback_count_q;
  reg                   fallback_done_q;
  reg                   fallback_s1;
  wire                  fallback_due;

  assign fallback_due = count_enable && slot_tick && !frame_good && !fallback_done_q &&
      (cfg_fallback_slots != {FALLBACK_W{1'b0}}) &&
      (fallback_count_q + 1'b1 >= {1'b0, cfg_fallback_slots});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fallback_count_q <= {FALLBACK_W{1'b0}};
      fallback_done_q  <= 1'b0;
      fallback_s1      <= 1'b0;
    end else begin
      fallback_s1 <= fallback_due;
      if (!count_enable || frame_good) begin
        fallback_count_q <= {FALLBACK_W{1'b0}};
        fallback_done_q  <= 1'b0;
      end else if (slot_tick) begin
        if (fallback_count_q != {FALLBACK_W{1'b1}}) begin
          fallback_count_q <= fallback_count_q + 1'b1;
        end
        if (fallback_due) begin
          fallback_done_q <= 1'b1;
        end
      end
    end
  end

  // STAGE 1, EDGES
  reg                valid_s1;
  reg  [LEVEL_W-1:0] level_s1;
  reg  [   TAPS-1:0] edge_s1;
  reg                preset_s1;
  reg                preset_edge_s1;
  reg                preset_fall_s1;
  reg  [        1:0] pidx_s1;

  wire [   TAPS-1:0] tap_edge;

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_edge
      assign tap_edge[tap] = last_known_q && (last_level_q[2*tap+:2] == REQ_HOLD) &&
          (request_level[2*tap+:2] != REQ_HOLD);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1       <= 1'b0;
      level_s1       <= {LEVEL_W{1'b0}};
      edge_s1        <= {TAPS{1'b0}};
      preset_s1      <= 1'b0;
      preset_edge_s1 <= 1'b0;
      preset_fall_s1 <= 1'b0;
      pidx_s1        <= 2'd0;
    end else begin
      valid_s1 <= frame_good;
      if (frame_good) begin
        level_s1       <= request_level;
        edge_s1        <= tap_edge;
        preset_s1      <= request_preset;
        preset_edge_s1 <= last_known_q && request_preset && !last_preset_q;
        preset_fall_s1 <= last_known_q && !request_preset && last_preset_q;
        pidx_s1        <= request_pidx;
      end
    end
  end

  // COEFFICIENT STATE
  reg  [COEF_BUS_W-1:0] coef_q;
  reg                   valid_q;
  reg  [   LEVEL_W-1:0] status_q;
  reg                   held_q;  // steps refused after a fallback until a preset
  reg  [     SUM_W-1:0] sum_q;  // magnitude sum, one cycle behind coef_q
  reg  [     FLAGS-1:0] headroom_q;  // bit SPAN+d: sum_q + d >= SUM_MAX

  // STAGE 2, STEPS IN TAP ORDER
  // The running magnitude change selects a precomputed headroom flag, so the
  // chain through the four taps is a few small muxes and no adder on the sum.
  wire [   DELTA_W-1:0] delta                                                    [0:TAPS];
  wire [COEF_BUS_W-1:0] coef_next;
  wire [   LEVEL_W-1:0] status_next;

  assign delta[0] = {DELTA_W{1'b0}};

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_step
      wire signed [COEF_W-1:0] value = coef_q[COEF_W*tap+:COEF_W];
      wire signed [COEF_W-1:0] limit_min = cfg_tap_min[COEF_W*tap+:COEF_W];
      wire signed [COEF_W-1:0] limit_max = cfg_tap_max[COEF_W*tap+:COEF_W];
      wire [1:0] level = level_s1[2*tap+:2];
      wire increment = (level == REQ_INC);
      wire raise = increment ? !value[COEF_W-1] : (value[COEF_W-1] || (value == 0));
      wire [DELTA_W-1:0] flag_index = delta[tap] + SPAN_DELTA;
      wire sum_full = headroom_q[flag_index];
      wire at_limit = increment ? (value >= limit_max) : (value <= limit_min);
      wire refused = at_limit || (raise && sum_full);
      wire step = valid_s1 && !preset_s1 && edge_s1[tap] && valid_q && !held_q &&
          (level != REQ_HOLD);
      wire applied = step && !refused;
      reg [COEF_W-1:0] value_next;
      reg [1:0] status_tap;
      reg [COEF_W-1:0] preset_value;

      always @(*) begin
        case (pidx_s1)
          2'd0:    preset_value = cfg_presets[0*COEF_BUS_W+COEF_W*tap+:COEF_W];
          2'd1:    preset_value = cfg_presets[1*COEF_BUS_W+COEF_W*tap+:COEF_W];
          2'd2:    preset_value = cfg_presets[2*COEF_BUS_W+COEF_W*tap+:COEF_W];
          default: preset_value = cfg_presets[3*COEF_BUS_W+COEF_W*tap+:COEF_W];
        endcase
      end

      always @(*) begin
        value_next = value;
        status_tap = status_q[2*tap+:2];
        if (valid_s1) begin
          if (preset_s1) begin
            if (preset_edge_s1) begin
              value_next = preset_value;
              status_tap = STS_ALL_UPDATED;
            end
          end else begin
            if (preset_fall_s1) begin
              status_tap = STS_NOT_UPD;
            end
            if (level == REQ_HOLD) begin
              status_tap = STS_NOT_UPD;
            end else if (step) begin
              if (refused) begin
                status_tap = increment ? STS_MAXIMUM : STS_MINIMUM;
              end else begin
                value_next = increment ? value + 1'b1 : value - 1'b1;
                status_tap = STS_UPDATED;
              end
            end
          end
        end
      end

      assign delta[tap+1] = !applied ? delta[tap] : raise ? delta[tap] + 1'b1 : delta[tap] - 1'b1;
      assign coef_next[COEF_W*tap+:COEF_W] = value_next;
      assign status_next[2*tap+:2] = status_tap;
    end
  endgenerate

  // A fallback and a frame never meet in stage 2, because a frame-good pulse
  // in the slot tick cycle holds the fallback off.
  wire preset_served = valid_s1 && preset_s1 && preset_edge_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q   <= {COEF_BUS_W{1'b0}};
      valid_q  <= 1'b0;
      held_q   <= 1'b0;
      status_q <= {LEVEL_W{1'b0}};
    end else if (fallback_s1) begin
      coef_q   <= cfg_recovery;
      valid_q  <= 1'b1;
      held_q   <= 1'b1;
      status_q <= {LEVEL_W{1'b0}};
    end else if (valid_s1) begin
      coef_q   <= coef_next;
      valid_q  <= valid_q || preset_served;
      held_q   <= held_q && !preset_served;
      status_q <= status_next;
    end
  end

  // MAGNITUDE SUM AND HEADROOM
  // Both trail coef_q, by one and two cycles. Frames are at least 12 cycles
  // apart, so they are current when the next frame reaches stage 2.
  wire [SUM_W-1:0] magnitude[0:TAPS-1];

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_magnitude
      wire [COEF_W-1:0] value = coef_q[COEF_W*tap+:COEF_W];
      assign magnitude[tap] = value[COEF_W-1] ? {{(SUM_W - COEF_W) {1'b0}}, -value} :
          {{(SUM_W - COEF_W) {1'b0}}, value};
    end
  endgenerate

  wire [SUM_W-1:0] sum_low = magnitude[0] + magnitude[1];
  wire [SUM_W-1:0] sum_high = magnitude[2] + magnitude[3];
  wire [FLAGS-1:0] headroom_next;

  genvar offset;
  generate
    for (offset = 0; offset < FLAGS; offset = offset + 1) begin : g_headroom
      // sum + (offset - SPAN) >= SUM_MAX, kept unsigned by adding SPAN to both sides
      localparam [WIDE_W-1:0] OFFSET = offset[WIDE_W-1:0];
      assign headroom_next[offset] = ({2'b00, sum_q} + OFFSET) >= ({2'b00, cfg_sum_max} + SPAN_WIDE);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q      <= {SUM_W{1'b0}};
      headroom_q <= {FLAGS{1'b0}};
    end else begin
      sum_q      <= sum_low + sum_high;
      headroom_q <= headroom_next;
    end
  end

  // OUTPUTS
  assign coef       = coef_q;
  assign coef_valid = valid_q;
  assign tap_status = status_q;
  assign fallback   = fallback_s1;

endmodule
