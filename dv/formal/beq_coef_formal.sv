module beq_coef_formal (
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [111:0] adc_data,
    input wire        adc_valid,
    input wire        adapt_freeze,
    input wire [31:0] dfe_dec,
    input wire [15:0] dfe_esign,
    input wire [ 1:0] dfe_prior
);

  `include "beq_defs.vh"

  localparam integer LANES = 16;
  localparam integer FFE_POST = 2;
  localparam integer NTAPS = FFE_POST + 3;
  localparam integer NCOEF = NTAPS + 2;
  localparam integer COEFS_W = BEQ_COEF_W * NCOEF;
  localparam integer MAIN = BEQ_FFE_PRE;
  localparam integer LEVEL = NTAPS;

  // CLOCK
  // The clock toggles at every step, and the clock gate of the adaptation
  // runs as in the design.
  wire clk;

  beq_formal_clock u_clock (.clk(clk));

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // APB3
  // A setup phase is followed by an access phase with the same address,
  // direction and data, held while PREADY is low. PENABLE is high only
  // in an access phase.
  reg        pending_q = 1'b0;
  reg [11:0] paddr_q;
  reg        pwrite_q;
  reg [31:0] pwdata_q;

  always @(posedge clk) begin
    pending_q <= psel && !(penable && rst_n);
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
  end

  always @* begin
    if (pending_q) assume (psel && penable && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q);
    else assume (!penable);
  end

  // REGISTERS AND ADAPTATION
  wire               adapt_enable;
  wire [        2:0] u_log2;
  wire [        3:0] mu_fast;
  wire [        3:0] mu_slow;
  wire [       15:0] fast_sets;
  wire               gear_restart;
  wire [  NCOEF-1:0] mask;
  wire [COEFS_W-1:0] limit_lower;
  wire [COEFS_W-1:0] limit_upper;
  wire [COEFS_W-1:0] next_lower;
  wire [COEFS_W-1:0] next_upper;
  wire               commit;
  wire [  NCOEF-1:0] load;
  wire [COEFS_W-1:0] load_value;
  wire               coef_reset;
  wire [COEFS_W-1:0] coef;
  wire [  NCOEF-1:0] clamp;
  wire               boundary;
  wire               restart;
  wire               adapting;
  wire               slow_gear;

  beq_regs #(
      .LANES   (LANES),
      .MLSD    (1),
      .FFE_POST(FFE_POST)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (),
      .pready       (),
      .pslverr      (),
      .irq          (),
      .thr_enable   (),
      .mode_request (),
      .adapt_enable (adapt_enable),
      .u_log2       (u_log2),
      .mu_fast      (mu_fast),
      .mu_slow      (mu_slow),
      .fast_sets    (fast_sets),
      .gear_restart (gear_restart),
      .mask         (mask),
      .limit_lower  (limit_lower),
      .limit_upper  (limit_upper),
      .next_lower   (next_lower),
      .next_upper   (next_upper),
      .commit       (commit),
      .load         (load),
      .load_value   (load_value),
      .coef_reset   (coef_reset),
      .mon_enable   (),
      .win_log2     (),
      .period_log2  (),
      .mse_threshold(),
      .settle_sets  (),
      .coef         (coef),
      .clamp        (clamp),
      .adapting     (adapting),
      .slow_gear    (slow_gear),
      .mse          (32'd0),
      .disagree     (32'd0),
      .windows      (16'd0),
      .settled      (1'b0),
      .settled_event(1'b0),
      .mse_event    (1'b0),
      .mode_in_use  (1'b0),
      .switch_busy  (1'b0),
      .drop_word    (1'b0)
  );

  beq_adapt #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) u_adapt (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (1'b0),
      .adc_data    (adc_data),
      .adc_valid   (adc_valid),
      .adapt_freeze(adapt_freeze),
      .adapt_enable(adapt_enable),
      .u_log2      (u_log2),
      .mu_fast     (mu_fast),
      .mu_slow     (mu_slow),
      .fast_sets   (fast_sets),
      .gear_restart(gear_restart),
      .mask        (mask),
      .limit_lower (limit_lower),
      .limit_upper (limit_upper),
      .next_lower  (next_lower),
      .next_upper  (next_upper),
      .commit      (commit),
      .load        (load),
      .load_value  (load_value),
      .coef_reset  (coef_reset),
      .dfe_dec     (dfe_dec),
      .dfe_esign   (dfe_esign),
      .dfe_valid   (1'b0),
      .dfe_phase   (4'd0),
      .dfe_prior   (dfe_prior),
      .coef        (coef),
      .clamp       (clamp),
      .boundary    (boundary),
      .restart     (restart),
      .adapting    (adapting),
      .slow_gear   (slow_gear),
      .gate_enable ()
  );

  // CLAMP OF THE SPECIFICATION
  // Upper limit first, then the lower one, so the lower limit wins where
  // the two cross. L compares unsigned, the taps and h1 signed in their
  // sign-extended slots.
  function automatic [9:0] clamped(input [9:0] value, input [9:0] lower, input [9:0] upper, input is_signed);
    reg [10:0] wide_value;
    reg [10:0] wide_lower;
    reg [10:0] wide_upper;
    reg [10:0] result;
    begin
      wide_value = {is_signed & value[9], value};
      wide_lower = {is_signed & lower[9], lower};
      wide_upper = {is_signed & upper[9], upper};
      result = ($signed(wide_value) > $signed(wide_upper)) ? wide_upper : wide_value;
      result = ($signed(result) < $signed(wide_lower)) ? wide_lower : result;
      clamped = result[9:0];
    end
  endfunction

  // LAST EDGE
  // running_q is set by an edge out of reset and cleared by any reset, so
  // the values taken at that edge belong to the logic after it.
  reg               running_q = 1'b0;
  reg [COEFS_W-1:0] coef_q;
  reg [COEFS_W-1:0] lower_q;
  reg [COEFS_W-1:0] upper_q;
  reg [  NCOEF-1:0] load_q;
  reg [COEFS_W-1:0] load_value_q;
  reg               coef_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  always @(posedge clk) begin
    coef_q       <= coef;
    lower_q      <= limit_lower;
    upper_q      <= limit_upper;
    load_q       <= load;
    load_value_q <= load_value;
    coef_reset_q <= coef_reset;
  end

  wire running = running_q && !first;

  // PROPERTIES
  // Every adapted coefficient lies within its limits in force. The set and
  // the limits change only after a set boundary (an adaptation boundary, a
  // commit or a coefficient reset). A coefficient loaded by a commit or a
  // coefficient reset takes its load value clamped to the limits after the
  // edge, whatever an update did at that edge, and one not loaded at a
  // commit that is no adaptation boundary keeps its value, clamped. A
  // coefficient reset loads the reset set, also over a commit in the same
  // write.
  genvar index;
  generate
    for (index = 0; index < NCOEF; index = index + 1) begin : g_coef
      localparam SIGNED = (index != LEVEL);
      localparam [9:0] RESET_VALUE = (index == MAIN) ? BEQ_MAIN_RESET : (index == LEVEL) ? BEQ_LEVEL_RESET : 10'd0;

      always @* if (running && coef_reset_q) assert (load_q[index] && load_value_q[index*10+:10] == RESET_VALUE);

      wire [9:0] value = coef[index*10+:10];
      wire [9:0] lower = limit_lower[index*10+:10];
      wire [9:0] upper = limit_upper[index*10+:10];

      if (index == MAIN) begin : g_main
        always @* if (running && load_q[index]) assert (value == load_value_q[index*10+:10]);
      end else begin : g_adapted
        always @* begin
          if (!first && rst_n) assert (value == clamped(value, lower, upper, SIGNED));
          if (running && load_q[index]) assert (value == clamped(load_value_q[index*10+:10], lower, upper, SIGNED));
          if (running && restart && !boundary && !load_q[index])
            assert (value == clamped(coef_q[index*10+:10], lower, upper, SIGNED));
        end
      end
    end
  endgenerate

  always @* begin
    if (running) begin
      if (coef != coef_q) assert (boundary || restart);
      if (limit_lower != lower_q || limit_upper != upper_q) assert (restart);
    end
  end

  // INDUCTION HELPERS
  // The pending-transfer flop of the registers is the harness's own, a
  // limit shadow not written equals its limit in force, an override holds
  // the integrator's whole part, and the whole part of every integrator lies
  // within the limits in force, which a masked boundary loads unclamped.
  // These names are read inside the units.
  always @* if (!first) assert (u_regs.armed_q == pending_q);

  generate
    for (index = 0; index < NCOEF; index = index + 1) begin : g_helper
      if (index != MAIN) begin : g_adapted
        localparam SIGNED = (index != LEVEL);
        wire signed [15:0] whole = $signed(u_adapt.g_coef[index].g_adapted.u_integ.integ_whole_q) +
            $signed({15'd0, u_adapt.g_coef[index].g_adapted.u_integ.integ_carry_q});
        wire [9:0] integrator = u_adapt.g_coef[index].g_adapted.u_integ.value;
        wire [9:0] override_whole = u_adapt.g_coef[index].g_adapted.u_integ.override_whole_q;
        wire signed [15:0] override_wide = SIGNED ? $signed({{6{override_whole[9]}}, override_whole}) :
            $signed({6'd0, override_whole});

        always @* begin
          if (!first) begin
            if (!u_regs.u_coef.g_coef[index].g_adapted.limit_written_q) begin
              assert (u_regs.u_coef.g_coef[index].g_adapted.lower_shadow_q == u_regs.u_coef.g_coef[index].g_adapted.lower_q);
              assert (u_regs.u_coef.g_coef[index].g_adapted.upper_shadow_q == u_regs.u_coef.g_coef[index].g_adapted.upper_q);
            end
            if (u_adapt.g_coef[index].g_adapted.u_integ.override_q)
              assert (whole == override_wide && !u_adapt.g_coef[index].g_adapted.u_integ.integ_carry_q);
            if (SIGNED) assert (whole >= -16'sd512 && whole <= 16'sd511);
            else assert (whole >= 16'sd0 && whole <= 16'sd1023);
            assert (integrator == clamped(integrator, limit_lower[index*10+:10], limit_upper[index*10+:10], SIGNED));
          end
        end
      end
    end
  endgenerate

endmodule
