// Next state of one adapted coefficient's integrator, override and active value for one step.
module beq_adapt_update #(
    parameter integer       GRAD_W  = 10,
    parameter integer       WHOLE_W = 12,
    parameter         [0:0] SIGNED  = 1'b1
) (
    step,
    integ_whole,
    integ_whole_carry,
    integ_fraction,
    integ_segment_carry,
    held_whole,
    override_q,
    override_whole_q,
    override_ones_q,
    active,
    update,
    masked,
    boundary,
    commit,
    load,
    load_value,
    lower,
    upper,
    lower_next,
    upper_next,
    whole_base,
    carry,
    fraction,
    segment_carry,
    override_next,
    override_whole_next,
    override_ones_next,
    active_next,
    clamp
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer UPPER_FLAGS = 2;  // room negative, zero
  localparam integer LOWER_FLAGS = 3;  // room negative, zero, one
  localparam integer SEGMENTS = 4;  // fraction segments with carries pending between them
  localparam integer SEGMENT_W = BEQ_ADAPT_FRAC / SEGMENTS;  // the top one takes the rest
  localparam integer STEP_W = GRAD_W + BEQ_ADAPT_FRAC;
  localparam integer DW = WHOLE_W + 1;  // limit less the whole part

  input wire [STEP_W-1:0] step;

  // integrator as the next update reads it, through the override
  input wire [WHOLE_W-1:0] integ_whole;
  input wire integ_whole_carry;
  input wire [BEQ_ADAPT_FRAC-1:0] integ_fraction;
  input wire [SEGMENTS-1:0] integ_segment_carry;
  input wire [BEQ_COEF_W-1:0] held_whole;  // its whole part with the pending carry
  input wire override_q;
  input wire [BEQ_COEF_W-1:0] override_whole_q;
  input wire override_ones_q;
  input wire [BEQ_COEF_W-1:0] active;

  input wire update;
  input wire masked;
  input wire boundary;
  input wire commit;  // commit or coefficient reset at this edge
  input wire load;
  input wire [BEQ_COEF_W-1:0] load_value;

  // limits in force, and in force after a commit at this edge
  input wire [WHOLE_W-1:0] lower;
  input wire [WHOLE_W-1:0] upper;
  input wire [WHOLE_W-1:0] lower_next;
  input wire [WHOLE_W-1:0] upper_next;

  output wire [WHOLE_W-1:0] whole_base;
  output wire carry;
  output wire [BEQ_ADAPT_FRAC-1:0] fraction;
  output wire [SEGMENTS-1:0] segment_carry;
  output reg override_next;
  output reg [BEQ_COEF_W-1:0] override_whole_next;
  output reg override_ones_next;
  output reg [BEQ_COEF_W-1:0] active_next;
  output reg clamp;

  // STEP
  wire [BEQ_ADAPT_FRAC-1:0] step_low = step[BEQ_ADAPT_FRAC-1:0];
  wire [GRAD_W-1:0] step_top = step[STEP_W-1:BEQ_ADAPT_FRAC];
  wire [WHOLE_W-1:0] step_whole;

  generate
    if (GRAD_W > WHOLE_W) begin : g_step_narrow
      // A step wider than the whole part is a sum shifted down by at least
      // the 2 of the taps, so its top bits repeat the sign.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GRAD_W-1:0] top = step_top;
      /* verilator lint_on UNUSEDSIGNAL */
      assign step_whole = top[WHOLE_W-1:0];
    end else begin : g_step_wide
      assign step_whole = {{(WHOLE_W - GRAD_W) {step_top[GRAD_W-1]}}, step_top};
    end
  endgenerate

  // FRACTION
  // Segment i generates a carry or passes one on where it is all ones. A
  // segment that passes the carry into it on becomes zero.
  wire [SEGMENTS:0] chain;

  assign chain[0] = 1'b0;

  genvar segment;
  generate
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin : g_segment
      localparam integer LOW = segment * SEGMENT_W;
      localparam integer WIDTH = (segment == SEGMENTS - 1) ? BEQ_ADAPT_FRAC - LOW : SEGMENT_W;
      wire [WIDTH:0] part = {1'b0, integ_fraction[LOW+:WIDTH]} + {1'b0, step_low[LOW+:WIDTH]} +
          {{WIDTH{1'b0}}, integ_segment_carry[segment] & (segment != 0)};
      wire ones = &part[WIDTH-1:0];
      wire pass = ones & chain[segment];
      assign chain[segment+1] = part[WIDTH] | pass;
      assign fraction[LOW+:WIDTH] = pass ? {WIDTH{1'b0}} : part[WIDTH-1:0];
      assign segment_carry[segment] = chain[segment] & ~ones;
    end
  endgenerate

  // WHOLE PART AND LIMIT COMPARES
  // The whole part's sum and its place against each limit are kept as nets,
  // so that synthesis cannot fold the late carry out of the fraction into
  // their carry chains. The carry then takes one gate to each decision and
  // one select to the sum. Room is the limit less the whole part of the sum
  // before that carry c: the sum is above the limit where room - c < 0, and
  // below it where room - c > 0.
  function exceeds(input [UPPER_FLAGS-1:0] place, input carry_in);
    begin
      exceeds = place[0] | (place[1] & carry_in);
    end
  endfunction

  function falls_short(input [LOWER_FLAGS-1:0] place, input carry_in);
    begin
      falls_short = ~place[0] & ~place[1] & ~(place[2] & carry_in);
    end
  endfunction

  assign carry = chain[SEGMENTS];
  (* keep *) wire [WHOLE_W-1:0] whole_sum = integ_whole + step_whole + {{(WHOLE_W - 1) {1'b0}}, integ_whole_carry};
  (* keep *) wire [BEQ_COEF_W-1:0] whole_plus = whole_sum[BEQ_COEF_W-1:0] + 1'b1;
  wire [BEQ_COEF_W-1:0] sum_whole = carry ? whole_plus : whole_sum[BEQ_COEF_W-1:0];

  assign whole_base = whole_sum;

  // The pending carry enters each room as its borrow.
  wire [DW-1:0] step_room = {step_whole[WHOLE_W-1], step_whole};
  wire [DW-1:0] integ_room = {integ_whole[WHOLE_W-1], integ_whole};
  wire [DW-1:0] room_upper;
  wire [DW-1:0] room_lower;
  wire [DW-1:0] room_upper_next;
  wire [DW-1:0] room_lower_next;

  beq_adapt_room #(
      .WIDTH(DW)
  ) u_room_upper (
      .limit ({upper[WHOLE_W-1], upper}),
      .step  (step_room),
      .integ (integ_room),
      .borrow(integ_whole_carry),
      .room  (room_upper)
  );

  beq_adapt_room #(
      .WIDTH(DW)
  ) u_room_lower (
      .limit ({lower[WHOLE_W-1], lower}),
      .step  (step_room),
      .integ (integ_room),
      .borrow(integ_whole_carry),
      .room  (room_lower)
  );

  beq_adapt_room #(
      .WIDTH(DW)
  ) u_room_upper_next (
      .limit ({upper_next[WHOLE_W-1], upper_next}),
      .step  (step_room),
      .integ (integ_room),
      .borrow(integ_whole_carry),
      .room  (room_upper_next)
  );

  beq_adapt_room #(
      .WIDTH(DW)
  ) u_room_lower_next (
      .limit ({lower_next[WHOLE_W-1], lower_next}),
      .step  (step_room),
      .integ (integ_room),
      .borrow(integ_whole_carry),
      .room  (room_lower_next)
  );

  // Place of each room: bit 0 negative, bit 1 zero, and for a lower limit
  // bit 2 one.
  (* keep *) wire [UPPER_FLAGS-1:0] place_upper = {room_upper == {DW{1'b0}}, room_upper[DW-1]};
  (* keep *) wire [LOWER_FLAGS-1:0] place_lower = {
    room_lower == {{(DW - 1) {1'b0}}, 1'b1}, room_lower == {DW{1'b0}}, room_lower[DW-1]
  };
  (* keep *) wire [UPPER_FLAGS-1:0] place_upper_next = {room_upper_next == {DW{1'b0}}, room_upper_next[DW-1]};
  (* keep *) wire [LOWER_FLAGS-1:0] place_lower_next = {
    room_lower_next == {{(DW - 1) {1'b0}}, 1'b1}, room_lower_next == {DW{1'b0}}, room_lower_next[DW-1]
  };

  // UPDATE CLAMP
  // To the limits in force, the upper limit first.
  wire crossed = $signed(upper) < $signed(lower);
  wire crossed_next = $signed(upper_next) < $signed(lower_next);
  wire above = exceeds(place_upper, carry);
  wire below = above ? crossed : falls_short(place_lower, carry);
  wire updated = update & ~masked;

  // COMMIT CLAMP
  // A whole value is clamped to the limits in force after a commit, upper
  // limit first. Bit 0 of the result says it was clamped and bit 1 that it
  // ended at the upper limit, where an integrator takes a fraction of ones.
  localparam integer CLAMP_W = BEQ_COEF_W + 2;

  function [CLAMP_W-1:0] commit_clamp(input [BEQ_COEF_W:0] value, input [BEQ_COEF_W:0] low, input [BEQ_COEF_W:0] high);
    reg is_above;
    reg is_below;
    begin
      is_above = $signed(value) > $signed(high);
      is_below = is_above ? ($signed(high) < $signed(low)) : ($signed(value) < $signed(low));
      commit_clamp = {
        is_below ? low[BEQ_COEF_W-1:0] : is_above ? high[BEQ_COEF_W-1:0] : value[BEQ_COEF_W-1:0],
        is_above & ~is_below,
        is_above | is_below
      };
    end
  endfunction

  wire sum_above = exceeds(place_upper_next, carry);
  wire sum_below = sum_above ? crossed_next : falls_short(place_lower_next, carry);
  wire [CLAMP_W-1:0] sum_clamp = {
    sum_below ? lower_next[BEQ_COEF_W-1:0] : sum_above ? upper_next[BEQ_COEF_W-1:0] : sum_whole,
    sum_above & ~sum_below,
    sum_above | sum_below
  };

  // The set's value apart from an updated coefficient at a boundary: a load,
  // the integrator at a masked boundary, or held. It and both limits in force
  // are clamped to the limits after a commit from flops, so that the update's
  // decisions only pick among them. Each candidate is clamped on its own, so
  // that the boundary and the load only pick a result.
  wire late = boundary & updated & ~load;
  wire [BEQ_COEF_W-1:0] early_field = load ? load_value : boundary ? held_whole : active;
  wire [BEQ_COEF_W:0] lower_next_wide = lower_next[BEQ_COEF_W:0];
  wire [BEQ_COEF_W:0] upper_next_wide = upper_next[BEQ_COEF_W:0];
  wire [BEQ_COEF_W:0] load_wide = {SIGNED & load_value[BEQ_COEF_W-1], load_value};
  wire [BEQ_COEF_W:0] held_wide = {SIGNED & held_whole[BEQ_COEF_W-1], held_whole};
  wire [BEQ_COEF_W:0] active_wide = {SIGNED & active[BEQ_COEF_W-1], active};
  (* keep *) wire [CLAMP_W-1:0] load_clamp = commit_clamp(load_wide, lower_next_wide, upper_next_wide);
  (* keep *) wire [CLAMP_W-1:0] held_clamp = commit_clamp(held_wide, lower_next_wide, upper_next_wide);
  (* keep *) wire [CLAMP_W-1:0] active_clamp = commit_clamp(active_wide, lower_next_wide, upper_next_wide);

  // The set's value takes a zero fraction at either limit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CLAMP_W-1:0] early_clamp = load ? load_clamp : boundary ? held_clamp : active_clamp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CLAMP_W-1:0] upper_clamp = commit_clamp(upper[BEQ_COEF_W:0], lower_next_wide, upper_next_wide);
  wire [CLAMP_W-1:0] lower_clamp = commit_clamp(lower[BEQ_COEF_W:0], lower_next_wide, upper_next_wide);
  wire early_commit = commit & early_clamp[0];
  wire upper_commit = commit & upper_clamp[0];
  wire lower_commit = commit & lower_clamp[0];
  wire sum_commit = commit & sum_clamp[0];
  wire [BEQ_COEF_W-1:0] early_set = early_commit ? early_clamp[CLAMP_W-1:2] : early_field;
  wire [BEQ_COEF_W-1:0] upper_set = upper_commit ? upper_clamp[CLAMP_W-1:2] : upper[BEQ_COEF_W-1:0];
  wire [BEQ_COEF_W-1:0] lower_set = lower_commit ? lower_clamp[CLAMP_W-1:2] : lower[BEQ_COEF_W-1:0];
  wire [BEQ_COEF_W-1:0] sum_set = sum_commit ? sum_clamp[CLAMP_W-1:2] : sum_whole;

  // An integrator whose value lies within the limits after a commit can
  // still lie outside them (a held value while the integrator has moved on),
  // and is then clamped as an update would clamp it.
  wire held_commit = commit & ~early_commit & held_clamp[0];

  // NEXT OVERRIDE AND ACTIVE VALUE
  // Without an update only a commit clamp overrides the integrator, and a
  // load overrides it with the value. An update that clamps overrides it
  // with the limit, or with the commit clamp of that limit or of the sum.
  always @(*) begin
    active_next         = early_set;
    override_next       = override_q | early_commit | held_commit;
    override_whole_next = early_commit ? early_set : held_commit ? held_clamp[CLAMP_W-1:2] : override_whole_q;
    override_ones_next  = early_commit ? 1'b0 : held_commit ? held_clamp[1] : override_ones_q;
    clamp               = early_commit | held_commit;
    if (load) begin
      override_next       = 1'b1;
      override_whole_next = early_set;
      override_ones_next  = 1'b0;
      clamp               = early_commit;
    end else if (late) begin
      if (below) begin
        active_next         = lower_set;
        override_next       = 1'b1;
        override_whole_next = lower_set;
        override_ones_next  = 1'b0;
        clamp               = 1'b1;
      end else if (above) begin
        active_next         = upper_set;
        override_next       = 1'b1;
        override_whole_next = upper_set;
        override_ones_next  = ~upper_commit;
        clamp               = 1'b1;
      end else begin
        active_next         = sum_set;
        override_next       = sum_commit;
        override_whole_next = sum_set;
        override_ones_next  = 1'b0;
        clamp               = sum_commit;
      end
    end else if (updated) begin
      if (early_commit) begin
        override_next       = 1'b1;
        override_whole_next = early_set;
        override_ones_next  = 1'b0;
        clamp               = 1'b1;
      end else if (below) begin
        override_next       = 1'b1;
        override_whole_next = lower_set;
        override_ones_next  = lower_commit & lower_clamp[1];
        clamp               = 1'b1;
      end else if (above) begin
        override_next       = 1'b1;
        override_whole_next = upper_set;
        override_ones_next  = ~upper_commit | upper_clamp[1];
        clamp               = 1'b1;
      end else begin
        override_next       = sum_commit;
        override_whole_next = sum_set;
        override_ones_next  = sum_commit & sum_clamp[1];
        clamp               = sum_commit;
      end
    end
  end

endmodule
