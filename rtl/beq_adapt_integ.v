// Integrator, limit clamp and active register of one adapted coefficient.
module beq_adapt_integ #(
    parameter integer       GRAD_W      = 10,
    parameter integer       SHIFT       = 2,
    parameter integer       WHOLE_W     = 12,
    parameter         [0:0] SIGNED      = 1'b1,
    parameter         [0:0] ALTERNATE   = 1'b0,
    parameter integer       RESET_VALUE = 0
) (
    clk,
    rst_n,
    gradient,
    gradient_alternate,
    mu,
    take_alternate,
    update,
    masked,
    boundary,
    commit,
    load,
    load_value,
    lower_field,
    upper_field,
    lower_next_field,
    upper_next_field,
    active,
    value,
    clamp
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;  // the adaptation's gated clock
  input wire rst_n;

  // update sums of the sampled lanes and the gear, edge n+9 to n+10
  input wire [GRAD_W-1:0] gradient;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GRAD_W-1:0] gradient_alternate;  // read where ALTERNATE is set
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BEQ_MU_W-1:0] mu;

  // update edge n+11
  /* verilator lint_off UNUSEDSIGNAL */
  input wire take_alternate;  // the step of the alternate sum, read where ALTERNATE is set
  /* verilator lint_on UNUSEDSIGNAL */
  input wire update;
  input wire masked;
  input wire boundary;
  input wire commit;  // commit or coefficient reset at this edge
  input wire load;
  input wire [BEQ_COEF_W-1:0] load_value;

  // limits in force, and in force after a commit at this edge
  input wire [BEQ_COEF_W-1:0] lower_field;
  input wire [BEQ_COEF_W-1:0] upper_field;
  input wire [BEQ_COEF_W-1:0] lower_next_field;
  input wire [BEQ_COEF_W-1:0] upper_next_field;

  output reg [BEQ_COEF_W-1:0] active;
  output wire [BEQ_COEF_W-1:0] value;  // the integrator's whole part
  output wire clamp;  // clamped at this edge

  localparam integer SEGMENTS = 4;  // fraction segments with carries pending between them
  localparam integer STEP_W = GRAD_W + BEQ_ADAPT_FRAC;
  localparam integer PAD = WHOLE_W - BEQ_COEF_W;
  localparam [BEQ_ADAPT_FRAC-1:0] FRAC_ZERO = {BEQ_ADAPT_FRAC{1'b0}};
  localparam [BEQ_COEF_W-1:0] RESET_BITS = RESET_VALUE[BEQ_COEF_W-1:0];

  // BUILD CHECK
  generate
    if ((PAD < 1) || (GRAD_W < 2)) begin : g_width_illegal
      beq_param_error_WHOLE_W_must_exceed_the_coefficient u_param_error ();
    end
  endgenerate

  // STEP, EDGE N+10
  // (u * 2^F) >>> (SHIFT + mu), the constant part of the shift first.
  function [STEP_W-1:0] step_of(input [GRAD_W-1:0] sum, input [BEQ_MU_W-1:0] shift);
    reg signed [STEP_W-1:0] scaled;
    begin
      scaled  = $signed({sum, FRAC_ZERO}) >>> SHIFT;
      step_of = scaled >>> shift;
    end
  endfunction

  reg [STEP_W-1:0] step_q;

  always @(posedge clk) begin
    step_q <= step_of(gradient, mu);
  end

  // INTEGRATOR
  // The integrator keeps carries pending for the next update: the one out of
  // the fraction into the whole part, and one into each segment of the
  // fraction above the lowest. Its value is (whole + whole carry) * 2^F plus
  // every segment with its pending carry at its place. No segment plus its
  // pending carry reaches the segment's span, so the whole part is exact.
  //
  // A clamp, load or commit clamp does not rewrite the fraction registers. It
  // sets the override, which stands for a whole value with a fraction of
  // zeros or ones and no pending carries, and the next update reads the
  // fraction through it. The whole part and its carry are stored as the next
  // update reads them, so the sums and limit compares of the update start
  // from flops.
  reg [WHOLE_W-1:0] integ_whole_q;
  reg integ_carry_q;
  reg [BEQ_ADAPT_FRAC-1:0] fraction_q;
  reg [SEGMENTS-1:0] segment_carry_q;  // bit 0 unused, the lowest segment has none
  reg override_q;
  (* keep *) reg override_fraction_q;  // copy of override_q for the fraction side
  reg [BEQ_COEF_W-1:0] override_whole_q;
  reg override_ones_q;

  wire [BEQ_ADAPT_FRAC-1:0] integ_fraction = override_fraction_q ? {BEQ_ADAPT_FRAC{override_ones_q}} : fraction_q;
  wire [SEGMENTS-1:0] integ_segment_carry = segment_carry_q & {SEGMENTS{~override_fraction_q}};
  wire [BEQ_COEF_W-1:0] held_whole = integ_whole_q[BEQ_COEF_W-1:0] + {{(BEQ_COEF_W - 1) {1'b0}}, integ_carry_q};

  wire [WHOLE_W-1:0] lower = {{PAD{SIGNED & lower_field[BEQ_COEF_W-1]}}, lower_field};
  wire [WHOLE_W-1:0] upper = {{PAD{SIGNED & upper_field[BEQ_COEF_W-1]}}, upper_field};
  wire [WHOLE_W-1:0] lower_next = {{PAD{SIGNED & lower_next_field[BEQ_COEF_W-1]}}, lower_next_field};
  wire [WHOLE_W-1:0] upper_next = {{PAD{SIGNED & upper_next_field[BEQ_COEF_W-1]}}, upper_next_field};

  assign value = held_whole;

  // NEXT STATE, EDGE N+11
  // A coefficient with an alternate sum registers both steps and forms the
  // next state of each, so that the choice, made from flops in the update
  // cycle, only picks one at the end.
  wire [WHOLE_W-1:0] whole_base;
  wire carry;
  wire [BEQ_ADAPT_FRAC-1:0] fraction;
  wire [SEGMENTS-1:0] segment_carry;
  wire override_next;
  wire [BEQ_COEF_W-1:0] override_whole_next;
  wire override_ones_next;
  wire [BEQ_COEF_W-1:0] active_next;

  localparam integer STATE_W = WHOLE_W + 1 + BEQ_ADAPT_FRAC + SEGMENTS + 1 + BEQ_COEF_W + 1 + BEQ_COEF_W + 1;

  wire [STATE_W-1:0] state_main;
  wire [STATE_W-1:0] state_next;

  beq_adapt_update #(
      .GRAD_W (GRAD_W),
      .WHOLE_W(WHOLE_W),
      .SIGNED (SIGNED)
  ) u_update (
      .step               (step_q),
      .integ_whole        (integ_whole_q),
      .integ_whole_carry  (integ_carry_q),
      .integ_fraction     (integ_fraction),
      .integ_segment_carry(integ_segment_carry),
      .held_whole         (held_whole),
      .override_q         (override_q),
      .override_whole_q   (override_whole_q),
      .override_ones_q    (override_ones_q),
      .active             (active),
      .update             (update),
      .masked             (masked),
      .boundary           (boundary),
      .commit             (commit),
      .load               (load),
      .load_value         (load_value),
      .lower              (lower),
      .upper              (upper),
      .lower_next         (lower_next),
      .upper_next         (upper_next),
      .whole_base         (state_main[STATE_W-1-:WHOLE_W]),
      .carry              (state_main[STATE_W-1-WHOLE_W]),
      .fraction           (state_main[STATE_W-2-WHOLE_W-:BEQ_ADAPT_FRAC]),
      .segment_carry      (state_main[STATE_W-2-WHOLE_W-BEQ_ADAPT_FRAC-:SEGMENTS]),
      .override_next      (state_main[BEQ_COEF_W+1+BEQ_COEF_W+1]),
      .override_whole_next(state_main[BEQ_COEF_W+1+BEQ_COEF_W:BEQ_COEF_W+2]),
      .override_ones_next (state_main[BEQ_COEF_W+1]),
      .active_next        (state_main[BEQ_COEF_W:1]),
      .clamp              (state_main[0])
  );

  generate
    if (ALTERNATE) begin : g_alternate
      reg  [ STEP_W-1:0] alternate_step_q;
      wire [STATE_W-1:0] state_alternate;

      always @(posedge clk) begin
        alternate_step_q <= step_of(gradient_alternate, mu);
      end

      beq_adapt_update #(
          .GRAD_W (GRAD_W),
          .WHOLE_W(WHOLE_W),
          .SIGNED (SIGNED)
      ) u_update (
          .step               (alternate_step_q),
          .integ_whole        (integ_whole_q),
          .integ_whole_carry  (integ_carry_q),
          .integ_fraction     (integ_fraction),
          .integ_segment_carry(integ_segment_carry),
          .held_whole         (held_whole),
          .override_q         (override_q),
          .override_whole_q   (override_whole_q),
          .override_ones_q    (override_ones_q),
          .active             (active),
          .update             (update),
          .masked             (masked),
          .boundary           (boundary),
          .commit             (commit),
          .load               (load),
          .load_value         (load_value),
          .lower              (lower),
          .upper              (upper),
          .lower_next         (lower_next),
          .upper_next         (upper_next),
          .whole_base         (state_alternate[STATE_W-1-:WHOLE_W]),
          .carry              (state_alternate[STATE_W-1-WHOLE_W]),
          .fraction           (state_alternate[STATE_W-2-WHOLE_W-:BEQ_ADAPT_FRAC]),
          .segment_carry      (state_alternate[STATE_W-2-WHOLE_W-BEQ_ADAPT_FRAC-:SEGMENTS]),
          .override_next      (state_alternate[BEQ_COEF_W+1+BEQ_COEF_W+1]),
          .override_whole_next(state_alternate[BEQ_COEF_W+1+BEQ_COEF_W:BEQ_COEF_W+2]),
          .override_ones_next (state_alternate[BEQ_COEF_W+1]),
          .active_next        (state_alternate[BEQ_COEF_W:1]),
          .clamp              (state_alternate[0])
      );

      assign state_next = take_alternate ? state_alternate : state_main;
    end else begin : g_single
      assign state_next = state_main;
    end
  endgenerate

  assign {whole_base, carry, fraction, segment_carry, override_next, override_whole_next, override_ones_next,
          active_next, clamp} = state_next;

  // REGISTERS
  // The fraction loads on every update, the override where an update clamps,
  // a commit clamps or a load wins. The whole part takes the override's value
  // where one is set, else the sum on an update.
  wire updated = update & ~masked;
  wire [WHOLE_W-1:0] override_wide = {{PAD{SIGNED & override_whole_next[BEQ_COEF_W-1]}}, override_whole_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fraction_q      <= FRAC_ZERO;
      segment_carry_q <= {SEGMENTS{1'b0}};
    end else if (updated) begin
      fraction_q      <= fraction;
      segment_carry_q <= segment_carry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_whole_q <= {{PAD{SIGNED & RESET_BITS[BEQ_COEF_W-1]}}, RESET_BITS};
      integ_carry_q <= 1'b0;
    end else if (override_next) begin
      integ_whole_q <= override_wide;
      integ_carry_q <= 1'b0;
    end else if (updated) begin
      integ_whole_q <= whole_base;
      integ_carry_q <= carry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      override_q          <= 1'b1;
      override_fraction_q <= 1'b1;
      override_whole_q    <= RESET_BITS;
      override_ones_q     <= 1'b0;
      active              <= RESET_BITS;
    end else begin
      override_q          <= override_next;
      override_fraction_q <= override_next;
      override_whole_q    <= override_whole_next;
      override_ones_q     <= override_ones_next;
      if (load || boundary || commit) begin
        active <= active_next;
      end
    end
  end

endmodule
