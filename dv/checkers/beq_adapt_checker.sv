module beq_adapt_checker #(
    parameter NTAPS = 8,
    parameter NCOEF = NTAPS + 2
) (
    clk,
    rst_n,
    limit_lower,
    limit_upper,
    commit,
    load,
    load_value,
    coef_reset,
    coef,
    boundary,
    restart
);

  `include "beq_defs.vh"

  localparam int COEFS_W = BEQ_COEF_W * NCOEF;
  localparam int MAIN = BEQ_FFE_PRE;
  localparam int LEVEL = NTAPS;

  input logic clk;
  input logic rst_n;
  input logic [COEFS_W-1:0] limit_lower;
  input logic [COEFS_W-1:0] limit_upper;
  input logic commit;
  input logic [NCOEF-1:0] load;
  input logic [COEFS_W-1:0] load_value;
  input logic coef_reset;
  input logic [COEFS_W-1:0] coef;
  input logic boundary;
  input logic restart;

  // Upper limit first, then the lower one, so the lower limit wins where the
  // two cross. L is unsigned, the taps and h1 are signed in their slots.
  function automatic logic [BEQ_COEF_W-1:0] clamped(logic [BEQ_COEF_W-1:0] value, logic [BEQ_COEF_W-1:0] lower,
                                                    logic [BEQ_COEF_W-1:0] upper, bit is_signed);
    logic signed [BEQ_COEF_W:0] wide_value = {is_signed & value[BEQ_COEF_W-1], value};
    logic signed [BEQ_COEF_W:0] wide_lower = {is_signed & lower[BEQ_COEF_W-1], lower};
    logic signed [BEQ_COEF_W:0] wide_upper = {is_signed & upper[BEQ_COEF_W-1], upper};
    logic signed [BEQ_COEF_W:0] result = (wide_value > wide_upper) ? wide_upper : wide_value;
    if (result < wide_lower) result = wide_lower;
    return result[BEQ_COEF_W-1:0];
  endfunction

  // SET BOUNDARIES
  // The set and the limits in force change only at a set boundary, which
  // the unit reports one edge later as boundary (adaptation) or restart
  // (commit or coefficient reset).
  assert property (@(posedge clk) disable iff (!rst_n) $changed(coef) |-> boundary || restart)
  else $error("beq_adapt: set changed at an edge that is no set boundary");

  assert property (@(posedge clk) disable iff (!rst_n) $changed(limit_lower) || $changed(limit_upper) |-> restart)
  else $error("beq_adapt: limits in force changed without a commit or coefficient reset");

  // EVERY COEFFICIENT
  // An adapted coefficient lies within its limits in force. A loaded one
  // takes its load value clamped to the limits after the edge, whatever an
  // update did at that edge, and one not loaded at a commit that is no
  // adaptation boundary keeps its value, clamped. A coefficient reset loads
  // the reset set, also over a commit in the same write.
  for (genvar index = 0; index < NCOEF; index++) begin : g_coef
    localparam bit SIGNED = (index != LEVEL);
    localparam logic [BEQ_COEF_W-1:0] RESET_VALUE = (index == MAIN) ? BEQ_MAIN_RESET :
        (index == LEVEL) ? BEQ_LEVEL_RESET : '0;
    wire [BEQ_COEF_W-1:0] value = coef[index*BEQ_COEF_W+:BEQ_COEF_W];
    wire [BEQ_COEF_W-1:0] lower = limit_lower[index*BEQ_COEF_W+:BEQ_COEF_W];
    wire [BEQ_COEF_W-1:0] upper = limit_upper[index*BEQ_COEF_W+:BEQ_COEF_W];
    wire [BEQ_COEF_W-1:0] loaded = load_value[index*BEQ_COEF_W+:BEQ_COEF_W];

    assert property (@(posedge clk) disable iff (!rst_n) coef_reset |-> load[index] && loaded == RESET_VALUE)
    else $error("beq_adapt: coefficient reset does not load the reset value of coefficient %0d", index);

    if (index == MAIN) begin : g_main
      assert property (@(posedge clk) disable iff (!rst_n) load[index] |=> value == $past(loaded))
      else $error("beq_adapt: main tap not loaded with its commit");
    end else begin : g_adapted
      assert property (@(posedge clk) disable iff (!rst_n) value == clamped(value, lower, upper, SIGNED))
      else $error("beq_adapt: coefficient %0d outside its limits in force", index);

      assert property (@(posedge clk) disable iff (!rst_n)
          load[index] |=> value == clamped($past(loaded), lower, upper, SIGNED))
      else $error("beq_adapt: coefficient %0d not loaded with its commit, clamped", index);

      assert property (@(posedge clk) disable iff (!rst_n)
          commit && !load[index] |=> boundary || value == clamped($past(value), lower, upper, SIGNED))
      else $error("beq_adapt: coefficient %0d not held and clamped at a commit", index);
    end
  end

endmodule
