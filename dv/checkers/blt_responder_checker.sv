module blt_responder_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_good,
    input logic [15:0] rx_req_field,
    input logic [27:0] cfg_tap_min,
    input logic [27:0] cfg_tap_max,
    input logic [ 8:0] cfg_sum_max,
    input logic        count_enable,
    input logic        slot_tick,
    input logic [15:0] cfg_fallback_slots,
    input logic [27:0] cfg_recovery,
    input logic [27:0] coef,
    input logic        coef_valid,
    input logic [ 7:0] tap_status,
    input logic        fallback
);

  localparam logic [1:0] STS_NOT_UPD = 2'b00;
  localparam logic [1:0] STS_UPDATED = 2'b01;
  localparam logic [1:0] STS_MINIMUM = 2'b10;
  localparam logic [1:0] STS_MAXIMUM = 2'b11;

  function automatic int value(input logic [27:0] bus, input int tap);
    return int'($signed(bus[7*tap+:7]));
  endfunction

  function automatic int magnitude(input int v);
    return (v < 0) ? -v : v;
  endfunction

  // OWN COPY OF THE LAST GOOD REQUEST
  logic       known_q;
  logic [7:0] level_q;
  logic       preset_q;
  logic [3:0] edge_now;
  logic       preset_edge_now;
  logic [7:0] level_now;

  always_comb begin
    for (int tap = 0; tap < 4; tap++) begin
      level_now[2*tap+:2] = (rx_req_field[2*tap+:2] == 2'b11) ? 2'b00 : rx_req_field[2*tap+:2];
      edge_now[tap] = known_q && level_q[2*tap+:2] == 2'b00 && level_now[2*tap+:2] != 2'b00 &&
          !rx_req_field[8];
    end
    preset_edge_now = known_q && rx_req_field[8] && !preset_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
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

  // EDGES OFFERED AND STEPS TAKEN
  // Outputs change two cycles after the frame-good pulse.
  logic [3:0] edge_s1, edge_s2;
  logic preset_s1, preset_s2;
  logic good_s1, good_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_s1   <= 4'h0;
      edge_s2   <= 4'h0;
      preset_s1 <= 1'b0;
      preset_s2 <= 1'b0;
      good_s1   <= 1'b0;
      good_s2   <= 1'b0;
    end else begin
      edge_s1   <= frame_good ? edge_now : 4'h0;
      edge_s2   <= edge_s1;
      preset_s1 <= frame_good && preset_edge_now;
      preset_s2 <= preset_s1;
      good_s1   <= frame_good;
      good_s2   <= good_s1;
    end
  end

  logic [27:0] coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) coef_q <= 28'd0;
    else coef_q <= coef;
  end

  // FALLBACK
  // Own count of silent slots, the spent flag of the silent spell, and the
  // refusal that lasts from a fallback to the next served preset.
  logic [16:0] silent_q;
  logic        spent_q;
  logic        held_q;
  logic        fallback_s2;
  logic        due;

  assign due = count_enable && slot_tick && !frame_good && !spent_q && cfg_fallback_slots != 16'd0 &&
      silent_q + 17'd1 >= {1'b0, cfg_fallback_slots};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silent_q    <= 17'd0;
      spent_q     <= 1'b0;
      held_q      <= 1'b0;
      fallback_s2 <= 1'b0;
    end else begin
      fallback_s2 <= fallback;
      if (!count_enable || frame_good) begin
        silent_q <= 17'd0;
        spent_q  <= 1'b0;
      end else begin
        if (slot_tick && silent_q != 17'hFFFF) silent_q <= silent_q + 17'd1;
        if (fallback) spent_q <= 1'b1;
      end
      if (fallback_s2) held_q <= 1'b1;
      else if (preset_s2) held_q <= 1'b0;
    end
  end

  a_fallback_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) fallback |-> $past(due));

  a_fallback_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) due |=> fallback);

  a_one_fallback_per_silence :
  assert property (@(posedge clk) disable iff (!rst_n) fallback |-> !spent_q);

  a_fallback_loads_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) fallback |=> coef == $past(
      cfg_recovery
  ) && coef_valid && tap_status == 8'h00);

  // LIMITS THE FRAME WAS SERVED WITH
  // The responder takes the limits in the cycle of the frame-good pulse or
  // the one after, and its outputs change in the cycle after that. A write in
  // either of those two cycles may or may not count, so a step is judged
  // against the looser of the two values and a refusal against the tighter.
  logic [27:0] tap_min_d1, tap_min_d2;
  logic [27:0] tap_max_d1, tap_max_d2;
  logic [ 8:0] sum_max_d1, sum_max_d2;

  always_ff @(posedge clk) begin
    tap_min_d1 <= cfg_tap_min;
    tap_min_d2 <= tap_min_d1;
    tap_max_d1 <= cfg_tap_max;
    tap_max_d2 <= tap_max_d1;
    sum_max_d1 <= cfg_sum_max;
    sum_max_d2 <= sum_max_d1;
  end

  wire [8:0] sum_max_loose = (sum_max_d1 > sum_max_d2) ? sum_max_d1 : sum_max_d2;
  wire [8:0] sum_max_tight = (sum_max_d1 < sum_max_d2) ? sum_max_d1 : sum_max_d2;

  logic [3:0] stepped;
  logic [3:0] moved;
  int running[0:4];
  logic [3:0] sum_full;

  always_comb begin
    running[0] = 0;
    for (int tap = 0; tap < 4; tap++) running[0] += magnitude(value(coef_q, tap));
    for (int tap = 0; tap < 4; tap++) begin
      moved[tap] = coef[7*tap+:7] != coef_q[7*tap+:7];
      stepped[tap] = moved[tap] && !preset_s2 && !fallback_s2;
      sum_full[tap] = running[tap] >= int'(sum_max_tight);
      running[tap+1] = running[tap] + magnitude(value(coef, tap)) - magnitude(value(coef_q, tap));
    end
  end

  int steps_taken;
  int edges_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_taken   <= 0;
      edges_offered <= 0;
    end else begin
      steps_taken   <= steps_taken + $countones(stepped);
      edges_offered <= edges_offered + $countones(edge_s2);
    end
  end

  // An edge is applied at most once, and only an edge moves a tap.
  a_step_only_on_edge :
  assert property (@(posedge clk) disable iff (!rst_n) (stepped & ~edge_s2) == 4'h0);

  a_steps_within_edges :
  assert property (@(posedge clk) disable iff (!rst_n) steps_taken <= edges_offered);

  a_no_change_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) !good_s2 && !fallback_s2 |-> coef == coef_q &&
      tap_status == $past(
      tap_status
  ) && coef_valid == $past(
      coef_valid
  ));

  a_invalid_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !coef_valid |-> coef == 28'd0 && tap_status == 8'h00);

  generate
    for (genvar tap = 0; tap < 4; tap++) begin : g_tap
      wire signed [6:0] present = coef[7*tap+:7];
      wire signed [6:0] previous = coef_q[7*tap+:7];
      wire signed [6:0] min_d1 = tap_min_d1[7*tap+:7];
      wire signed [6:0] min_d2 = tap_min_d2[7*tap+:7];
      wire signed [6:0] max_d1 = tap_max_d1[7*tap+:7];
      wire signed [6:0] max_d2 = tap_max_d2[7*tap+:7];
      wire signed [6:0] min_loose = (min_d1 < min_d2) ? min_d1 : min_d2;
      wire signed [6:0] min_tight = (min_d1 > min_d2) ? min_d1 : min_d2;
      wire signed [6:0] max_loose = (max_d1 > max_d2) ? max_d1 : max_d2;
      wire signed [6:0] max_tight = (max_d1 < max_d2) ? max_d1 : max_d2;
      wire [1:0] status = tap_status[2*tap+:2];

      // A step moves by one code, stays within the tap limits and says updated.
      a_step_size :
      assert property (@(posedge clk) disable iff (!rst_n)
          stepped[tap] |-> (present == previous + 7'sd1 || present == previous - 7'sd1) && status == STS_UPDATED);

      // Limits written below a coefficient let it step back towards them, so
      // a step may only never move further outside.
      a_step_within_limits :
      assert property (@(posedge clk) disable iff (!rst_n)
          stepped[tap] |-> (present >= min_loose || present > previous) &&
          (present <= max_loose || present < previous));

      a_step_within_sum :
      assert property (@(posedge clk) disable iff (!rst_n) stepped[tap] && magnitude(
          int'(present)
      ) > magnitude(
          int'(previous)
      ) |-> running[tap+1] <= int'(sum_max_loose));

      // Maximum or minimum only at a limit or with the running sum at SUM_MAX.
      a_maximum_at_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          good_s2 && edge_s2[tap] && status == STS_MAXIMUM |->
          !moved[tap] && (previous >= max_tight || (previous >= 0 && sum_full[tap])));

      a_minimum_at_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          good_s2 && edge_s2[tap] && status == STS_MINIMUM |->
          !moved[tap] && (previous <= min_tight || (previous <= 0 && sum_full[tap])));

      a_refusal_only_on_edge :
      assert property (@(posedge clk) disable iff (!rst_n)
          good_s2 && (status == STS_MAXIMUM || status == STS_MINIMUM) && !edge_s2[tap] |->
          status == $past(
          tap_status[2*tap+:2]
      ));

      a_preset_updates :
      assert property (@(posedge clk) disable iff (!rst_n)
          preset_s2 |-> coef_valid && status == STS_UPDATED);
    end
  endgenerate

  a_no_step_until_preset :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> stepped == 4'h0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({coef, coef_valid, tap_status}));

endmodule

bind blt_responder blt_responder_checker u_blt_responder_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .frame_good        (frame_good),
    .rx_req_field      (rx_req_field),
    .cfg_tap_min       (cfg_tap_min),
    .cfg_tap_max       (cfg_tap_max),
    .cfg_sum_max       (cfg_sum_max),
    .count_enable      (count_enable),
    .slot_tick         (slot_tick),
    .cfg_fallback_slots(cfg_fallback_slots),
    .cfg_recovery      (cfg_recovery),
    .coef              (coef),
    .coef_valid        (coef_valid),
    .tap_status        (tap_status),
    .fallback          (fallback)
);
