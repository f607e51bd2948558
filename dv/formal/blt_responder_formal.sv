module blt_responder_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         frame_good,
    input wire [ 15:0] rx_req_field,
    input wire [ 27:0] cfg_tap_min,
    input wire [ 27:0] cfg_tap_max,
    input wire [  8:0] cfg_sum_max,
    input wire [111:0] cfg_presets,
    input wire         count_enable,
    input wire         slot_tick,
    input wire [ 15:0] cfg_fallback_slots,
    input wire [ 27:0] cfg_recovery
);

  localparam integer TAPS = 4;
  localparam integer FRAME_GAP = 12;  // deframer frame-end spacing
  localparam [1:0] HOLD = 2'b00;
  localparam [1:0] INC = 2'b01;
  localparam [1:0] NOT_UPDATED = 2'b00;
  localparam [1:0] UPDATED = 2'b01;
  localparam [1:0] MINIMUM = 2'b10;
  localparam [1:0] MAXIMUM = 2'b11;

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // RESPONDER
  wire [27:0] coef;
  wire        coef_valid;
  wire [ 7:0] tap_status;
  wire        fallback;

  blt_responder u_responder (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_good        (frame_good),
      .rx_req_field      (rx_req_field),
      .cfg_tap_min       (cfg_tap_min),
      .cfg_tap_max       (cfg_tap_max),
      .cfg_sum_max       (cfg_sum_max),
      .cfg_presets       (cfg_presets),
      .count_enable      (count_enable),
      .slot_tick         (slot_tick),
      .cfg_fallback_slots(cfg_fallback_slots),
      .cfg_recovery      (cfg_recovery),
      .coef              (coef),
      .coef_valid        (coef_valid),
      .tap_status        (tap_status),
      .fallback          (fallback)
  );

  // CONFIGURATION
  // Limits, presets and the recovery preset are held for the whole proof,
  // each preset inside the tap limits and SUM_MAX.
  wire [139:0] loaded = {cfg_recovery, cfg_presets};
  reg  [ 27:0] tap_min_q;
  reg  [ 27:0] tap_max_q;
  reg  [  8:0] sum_max_q;
  reg  [139:0] loaded_q;

  always @(posedge clk) begin
    tap_min_q <= cfg_tap_min;
    tap_max_q <= cfg_tap_max;
    sum_max_q <= cfg_sum_max;
    loaded_q  <= loaded;
  end

  always @* begin
    if (!first) begin
      assume (cfg_tap_min == tap_min_q && cfg_tap_max == tap_max_q);
      assume (cfg_sum_max == sum_max_q && loaded == loaded_q);
    end
  end

  function [8:0] magnitude;
    input [6:0] value;
    begin
      magnitude = value[6] ? {2'b00, -value} : {2'b00, value};
    end
  endfunction

  genvar tap;
  genvar preset;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_limits
      wire signed [6:0] limit_min = cfg_tap_min[7*tap+:7];
      wire signed [6:0] limit_max = cfg_tap_max[7*tap+:7];

      always @* assume (limit_min <= limit_max);

      for (preset = 0; preset < 5; preset = preset + 1) begin : g_preset
        wire signed [6:0] value = loaded[28*preset+7*tap+:7];

        always @* assume (value >= limit_min && value <= limit_max);
      end
    end

    for (preset = 0; preset < 5; preset = preset + 1) begin : g_preset_sum
      wire [27:0] values = loaded[28*preset+:28];

      always @* begin
        assume (magnitude(values[6:0]) + magnitude(values[13:7]) + magnitude(values[20:14]) +
                magnitude(values[27:21]) <= cfg_sum_max);
      end
    end
  endgenerate

  // FRAME SPACING
  reg [3:0] gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= 4'd0;
    end else if (frame_good) begin
      gap_q <= FRAME_GAP - 1;
    end else if (gap_q != 4'd0) begin
      gap_q <= gap_q - 4'd1;
    end
  end

  always @* if (rst_n && frame_good) assume (gap_q == 4'd0);

  // REFERENCE OF THE LAST GOOD REQUEST
  // Bad frames and lock losses are good pulses that do not come.
  reg        known_q;
  reg  [7:0] level_q;
  reg        preset_q;
  wire [7:0] level_now;
  wire [3:0] edge_now;

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_edge
      assign level_now[2*tap+:2] = (rx_req_field[2*tap+:2] == 2'b11) ? HOLD : rx_req_field[2*tap+:2];
      assign edge_now[tap] = known_q && (level_q[2*tap+:2] == HOLD) && (level_now[2*tap+:2] != HOLD);
    end
  endgenerate

  wire preset_edge_now = known_q && rx_req_field[8] && !preset_q;
  wire preset_fall_now = known_q && !rx_req_field[8] && preset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q  <= 1'b0;
      level_q  <= 8'h00;
      preset_q <= 1'b0;
    end else if (frame_good) begin
      known_q  <= 1'b1;
      level_q  <= level_now;
      preset_q <= rx_req_field[8];
    end
  end

  // FRAME IN FLIGHT
  // The responder's outputs take the frame two cycles after its good pulse.
  reg        due_s1;
  reg        due_s2;
  reg [ 7:0] level_s1;
  reg [ 7:0] level_s2;
  reg [ 3:0] edge_s1;
  reg [ 3:0] edge_s2;
  reg        preset_s1;
  reg        preset_s2;
  reg        preset_edge_s1;
  reg        preset_edge_s2;
  reg        preset_fall_s1;
  reg        preset_fall_s2;
  reg [ 1:0] pidx_s1;
  reg [ 1:0] pidx_s2;
  reg [27:0] coef_q;
  reg        valid_q;
  reg [ 7:0] status_q;
  reg        fallback_q;
  reg        held_q;  // tap steps refused from a fallback until a preset is served

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fallback_q <= 1'b0;
      held_q     <= 1'b0;
    end else begin
      fallback_q <= fallback;
      if (fallback_q) begin
        held_q <= 1'b1;
      end else if (due_s2 && preset_s2 && preset_edge_s2) begin
        held_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_s1         <= 1'b0;
      due_s2         <= 1'b0;
      level_s1       <= 8'h00;
      level_s2       <= 8'h00;
      edge_s1        <= 4'h0;
      edge_s2        <= 4'h0;
      preset_s1      <= 1'b0;
      preset_s2      <= 1'b0;
      preset_edge_s1 <= 1'b0;
      preset_edge_s2 <= 1'b0;
      preset_fall_s1 <= 1'b0;
      preset_fall_s2 <= 1'b0;
      pidx_s1        <= 2'd0;
      pidx_s2        <= 2'd0;
      coef_q         <= 28'd0;
      valid_q        <= 1'b0;
      status_q       <= 8'h00;
    end else begin
      due_s1         <= frame_good;
      due_s2         <= due_s1;
      level_s1       <= level_now;
      level_s2       <= level_s1;
      edge_s1        <= edge_now;
      edge_s2        <= edge_s1;
      preset_s1      <= rx_req_field[8];
      preset_s2      <= preset_s1;
      preset_edge_s1 <= preset_edge_now;
      preset_edge_s2 <= preset_edge_s1;
      preset_fall_s1 <= preset_fall_now;
      preset_fall_s2 <= preset_fall_s1;
      pidx_s1        <= rx_req_field[10:9];
      pidx_s2        <= pidx_s1;
      coef_q         <= coef;
      valid_q        <= coef_valid;
      status_q       <= tap_status;
    end
  end

  // RUNNING SUM IN TAP ORDER
  // Taps before t count with their new value, t and after with their old one.
  wire [8:0] running[0:TAPS];
  wire [8:0] sum_now = magnitude(
      coef[6:0]
  ) + magnitude(
      coef[13:7]
  ) + magnitude(
      coef[20:14]
  ) + magnitude(
      coef[27:21]
  );

  assign running[0] = magnitude(
      coef_q[6:0]
  ) + magnitude(
      coef_q[13:7]
  ) + magnitude(
      coef_q[20:14]
  ) + magnitude(
      coef_q[27:21]
  );

  wire [27:0] preset_values = cfg_presets[28*pidx_s2+:28];
  wire        checking = rst_n && !first;

  // STATE OF THE RESPONDER
  // These relations are what the induction needs. Each follows from the
  // pipeline and holds in every cycle.
  reg  [ 8:0] sum_before_q;
  reg  [ 1:0] settled_q;  // headroom flags are reset, not computed, for two cycles

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_before_q <= 9'd0;
      settled_q    <= 2'd0;
    end else begin
      sum_before_q <= running[0];
      settled_q    <= {settled_q[0], 1'b1};
    end
  end

  integer flag;

  always @* begin
    if (checking) begin
      assert (u_responder.last_known_q == known_q && u_responder.last_level_q == level_q);
      assert (u_responder.last_preset_q == preset_q);
      assert (u_responder.valid_s1 == due_s1);
      if (due_s1) begin
        assert (u_responder.level_s1 == level_s1 && u_responder.edge_s1 == edge_s1);
        assert (u_responder.preset_s1 == preset_s1 && u_responder.pidx_s1 == pidx_s1);
        assert (u_responder.preset_edge_s1 == preset_edge_s1);
        assert (u_responder.preset_fall_s1 == preset_fall_s1);
      end
      assert (u_responder.sum_q == running[0]);
      assert (u_responder.held_q == (fallback_q || (held_q && !(due_s2 && preset_s2 && preset_edge_s2))));
      assert (u_responder.fallback_s1 == fallback);
      assert (!(u_responder.fallback_s1 && u_responder.valid_s1));
      for (flag = 0; flag < 8; flag = flag + 1) begin
        if (settled_q[1])
          assert (u_responder.headroom_q[flag] == ({2'b00, sum_before_q} + flag >= {2'b00, cfg_sum_max} + 3));
      end
      if (due_s1) assert (gap_q == FRAME_GAP - 1);
      if (due_s2) assert (gap_q == FRAME_GAP - 2);
    end
  end

  always @* begin
    if (checking) begin
      if (fallback_q) begin
        // the recovery preset, valid, all statuses not updated
        assert (!due_s2 && coef == cfg_recovery && coef_valid && tap_status == 8'h00);
      end else if (!due_s2) begin
        assert (coef == coef_q && coef_valid == valid_q && tap_status == status_q);
      end else if (preset_s2 && preset_edge_s2) begin
        assert (coef == preset_values && coef_valid && tap_status == {4{UPDATED}});
      end else if (preset_s2) begin
        assert (coef == coef_q && coef_valid == valid_q && tap_status == status_q);
      end else begin
        assert (coef_valid == valid_q);
      end

      if (coef_valid) assert (sum_now <= cfg_sum_max);
      if (!coef_valid) assert (coef == 28'd0 && tap_status == 8'h00);
    end
  end

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_check
      wire signed [6:0] value = coef[7*tap+:7];
      wire signed [6:0] previous = coef_q[7*tap+:7];
      wire signed [6:0] limit_min = cfg_tap_min[7*tap+:7];
      wire signed [6:0] limit_max = cfg_tap_max[7*tap+:7];
      wire [1:0] level = level_s2[2*tap+:2];
      wire [1:0] status = tap_status[2*tap+:2];
      wire [1:0] status_before = status_q[2*tap+:2];
      wire increment = (level == INC);
      wire raise = increment ? (previous >= 0) : (previous <= 0);
      wire at_limit = increment ? (previous >= limit_max) : (previous <= limit_min);
      wire sum_full = (running[tap] >= cfg_sum_max);
      wire refused = at_limit || (raise && sum_full);
      wire tap_frame = due_s2 && !preset_s2;
      wire step_due = tap_frame && edge_s2[tap] && valid_q && !held_q;
      wire signed [6:0] stepped = increment ? previous + 7'sd1 : previous - 7'sd1;

      assign running[tap+1] = running[tap] + magnitude(
          coef[7*tap+:7]
      ) - magnitude(
          coef_q[7*tap+:7]
      );

      always @* begin
        if (checking) begin
          // inside the tap limits
          if (coef_valid) assert (value >= limit_min && value <= limit_max);

          if (tap_frame) begin
            if (step_due && refused) begin
              // refused at a limit, unchanged
              assert (value == previous && status == (increment ? MAXIMUM : MINIMUM));
            end else if (step_due) begin
              // applied once, one code
              assert (value == stepped && status == UPDATED);
            end else begin
              // no edge, or no valid coefficients: nothing applied
              assert (value == previous);
              if (level == HOLD) begin
                assert (status == NOT_UPDATED);
              end else if (preset_fall_s2) begin
                assert (status == NOT_UPDATED);
              end else begin
                assert (status == status_before);
              end
            end
          end
        end
      end
    end
  endgenerate

endmodule
