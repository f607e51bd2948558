// Eye monitor edge search, closed-eye dwells and window results.
module blt_eye_search #(
    parameter integer HIT_W = 29
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire             abort,        // ends the window, code and results kept
    input  wire             step_done,    // last tick of a dwell
    input  wire             above,        // ratio of the dwell above the target
    input  wire [HIT_W-1:0] hit_total,
    output wire [      6:0] code,
    output wire [      1:0] class_level,
    output wire             hit_err,
    output wire             more,         // another dwell follows this one
    output wire             busy,
    output wire             done,
    output wire [     23:0] heights,
    output wire [      7:0] min_height,
    output wire [      1:0] worst_eye,
    output wire [     23:0] closed_fig,
    output wire [     41:0] edges
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CODE_W = EYE_CODE_W;
  localparam integer HEIGHT_W = EYE_HEIGHT_W;
  localparam integer FIG_W = EYE_FIG_W;
  localparam integer EYES = 3;
  localparam integer EDGE_W = 3;
  localparam integer STEP_W = 3;
  localparam integer PHASE_W = 3;

  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_SEARCH = 3'd1;
  localparam [PHASE_W-1:0] PH_CLOSED_UPPER = 3'd2;
  localparam [PHASE_W-1:0] PH_CLOSED_LOWER = 3'd3;
  localparam [PHASE_W-1:0] PH_PUBLISH = 3'd4;

  localparam [EDGE_W-1:0] LAST_EDGE = 3'd5;  // eye 2 lower
  localparam integer FIRST_STEP_INDEX = EYE_SEARCH_STEPS - 1;
  localparam [STEP_W-1:0] FIRST_STEP = FIRST_STEP_INDEX[STEP_W-1:0];
  localparam [CODE_W-1:0] UPPER_START = 7'h40;  // -64
  localparam [CODE_W-1:0] LOWER_START = 7'h3F;  // 63
  localparam [CODE_W-1:0] UPPER_FIRST_CODE = 7'h00;  // -64 + 64
  localparam [CODE_W-1:0] LOWER_FIRST_CODE = 7'h7F;  // 63 - 64
  localparam [FIG_W-1:0] FIG_MAX = {FIG_W{1'b1}};
  localparam [CODE_W-1:0] CODE_MAX = 7'h3F;  // 63
  localparam [CODE_W-1:0] CODE_MIN = 7'h40;  // -64
  localparam [CODE_W:0] CLOSED_STEP = EYE_CLOSED_OFFSET[CODE_W:0];

  // HELPERS
  function [HEIGHT_W-1:0] eye_height;
    input [CODE_W-1:0] upper;
    input [CODE_W-1:0] lower;
    reg [HEIGHT_W-1:0] diff;
    begin
      diff = {upper[CODE_W-1], upper} - {lower[CODE_W-1], lower};
      eye_height = diff[HEIGHT_W-1] ? {HEIGHT_W{1'b0}} : diff;
    end
  endfunction

  function [1:0] worst_of;
    input [HEIGHT_W-1:0] height0;
    input [HEIGHT_W-1:0] height1;
    input [HEIGHT_W-1:0] height2;
    begin
      if ((height0 <= height1) && (height0 <= height2)) begin
        worst_of = 2'd0;
      end else if (height1 <= height2) begin
        worst_of = 2'd1;
      end else begin
        worst_of = 2'd2;
      end
    end
  endfunction

  // The two top bits of the widened code differ only when it left -64..63.
  function [CODE_W-1:0] above_edge;
    input [CODE_W-1:0] upper;
    reg [CODE_W:0] total;
    begin
      total = {upper[CODE_W-1], upper} + CLOSED_STEP;
      above_edge = (total[CODE_W:CODE_W-1] == 2'b01) ? CODE_MAX : total[CODE_W-1:0];
    end
  endfunction

  function [CODE_W-1:0] below_edge;
    input [CODE_W-1:0] lower;
    reg [CODE_W:0] total;
    begin
      total = {lower[CODE_W-1], lower} - CLOSED_STEP;
      below_edge = (total[CODE_W:CODE_W-1] == 2'b10) ? CODE_MIN : total[CODE_W-1:0];
    end
  endfunction

  // STATE
  reg [PHASE_W-1:0] phase_q;
  reg [EDGE_W-1:0] edge_q;
  reg [STEP_W-1:0] step_q;
  reg [CODE_W-1:0] code_q;
  reg [EYES*CODE_W-1:0] upper_q;
  reg [EYES*CODE_W-1:0] lower_q;
  reg [1:0] worst_q;
  reg [HIT_W-1:0] hits_saved_q;
  reg [FIG_W-1:0] closed_q;

  // Closed-eye decision for both outcomes of the last dwell, so the first
  // closed-eye code is ready in the tick that ends the search.
  reg keep_zero_q;
  reg [1:0] keep_worst_q;
  reg [CODE_W-1:0] keep_above_q;
  reg [CODE_W-1:0] keep_below_q;
  reg move_zero_q;
  reg [1:0] move_worst_q;
  reg [CODE_W-1:0] move_above_q;
  reg [CODE_W-1:0] move_below_q;
  reg [CODE_W-1:0] below_q;  // code of the second closed-eye dwell

  // RESULTS
  reg done_q;
  reg [EYES*HEIGHT_W-1:0] heights_q;
  reg [HEIGHT_W-1:0] min_q;
  reg [1:0] worst_eye_q;
  reg [FIG_W-1:0] closed_fig_q;
  reg [2*EYES*CODE_W-1:0] edges_q;

  // PRESENT EDGE
  wire [1:0] eye = edge_q[EDGE_W-1:1];
  wire is_lower = edge_q[0];
  wire [        CODE_W-1:0] upper_now = (eye == 2'd0) ? upper_q[0+:CODE_W] :
      (eye == 2'd1) ? upper_q[CODE_W+:CODE_W] : upper_q[2*CODE_W+:CODE_W];
  wire [        CODE_W-1:0] lower_now = (eye == 2'd0) ? lower_q[0+:CODE_W] :
      (eye == 2'd1) ? lower_q[CODE_W+:CODE_W] : lower_q[2*CODE_W+:CODE_W];
  wire [CODE_W-1:0] edge_now = is_lower ? lower_now : upper_now;
  wire [CODE_W-1:0] edge_next = above ? edge_now : code_q;
  wire [CODE_W-1:0] half_step = {{(CODE_W - 1) {1'b0}}, 1'b1} << step_q >> 1;
  wire last_step = (step_q == {STEP_W{1'b0}});
  wire last_search = last_step & (edge_q == LAST_EDGE);

  // FINAL HEIGHTS FOR BOTH OUTCOMES
  wire [CODE_W-1:0] upper0 = upper_q[0*CODE_W+:CODE_W];
  wire [CODE_W-1:0] upper1 = upper_q[1*CODE_W+:CODE_W];
  wire [CODE_W-1:0] upper2 = upper_q[2*CODE_W+:CODE_W];
  wire [CODE_W-1:0] lower0 = lower_q[0*CODE_W+:CODE_W];
  wire [CODE_W-1:0] lower1 = lower_q[1*CODE_W+:CODE_W];
  wire [CODE_W-1:0] lower2 = lower_q[2*CODE_W+:CODE_W];
  wire [HEIGHT_W-1:0] height0 = eye_height(upper0, lower0);
  wire [HEIGHT_W-1:0] height1 = eye_height(upper1, lower1);
  wire [HEIGHT_W-1:0] height2_keep = eye_height(upper2, lower2);
  wire [HEIGHT_W-1:0] height2_move = eye_height(upper2, code_q);
  wire [1:0] keep_worst = worst_of(height0, height1, height2_keep);
  wire [1:0] move_worst = worst_of(height0, height1, height2_move);
  wire [HEIGHT_W-1:0] common_min = (height0 <= height1) ? height0 : height1;
  wire keep_zero = (common_min == {HEIGHT_W{1'b0}}) | (height2_keep == {HEIGHT_W{1'b0}});
  wire move_zero = (common_min == {HEIGHT_W{1'b0}}) | (height2_move == {HEIGHT_W{1'b0}});
  wire [CODE_W-1:0] above0 = above_edge(upper0);
  wire [CODE_W-1:0] above1 = above_edge(upper1);
  wire [CODE_W-1:0] above2 = above_edge(upper2);
  wire [CODE_W-1:0] below0 = below_edge(lower0);
  wire [CODE_W-1:0] below1 = below_edge(lower1);
  wire [CODE_W-1:0] below2_keep = below_edge(lower2);
  wire [CODE_W-1:0] below2_move = below_edge(code_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_zero_q  <= 1'b0;
      keep_worst_q <= 2'd0;
      keep_above_q <= {CODE_W{1'b0}};
      keep_below_q <= {CODE_W{1'b0}};
      move_zero_q  <= 1'b0;
      move_worst_q <= 2'd0;
      move_above_q <= {CODE_W{1'b0}};
      move_below_q <= {CODE_W{1'b0}};
    end else begin
      keep_zero_q  <= keep_zero;
      keep_worst_q <= keep_worst;
      keep_above_q <= (keep_worst == 2'd0) ? above0 : (keep_worst == 2'd1) ? above1 : above2;
      keep_below_q <= (keep_worst == 2'd0) ? below0 : (keep_worst == 2'd1) ? below1 : below2_keep;
      move_zero_q  <= move_zero;
      move_worst_q <= move_worst;
      move_above_q <= (move_worst == 2'd0) ? above0 : (move_worst == 2'd1) ? above1 : above2;
      move_below_q <= (move_worst == 2'd0) ? below0 : (move_worst == 2'd1) ? below1 : below2_move;
    end
  end

  // The last dwell keeps the lower edge when its ratio is above the target.
  wire closed_needed = above ? keep_zero_q : move_zero_q;
  wire [1:0] closed_worst = above ? keep_worst_q : move_worst_q;
  wire [CODE_W-1:0] closed_above = above ? keep_above_q : move_above_q;
  wire [CODE_W-1:0] closed_below = above ? keep_below_q : move_below_q;

  // CLOSED-EYE SUM
  wire [HIT_W:0] closed_sum = {1'b0, hits_saved_q} + {1'b0, hit_total};
  wire closed_over = |closed_sum[HIT_W:FIG_W];
  wire [FIG_W-1:0] closed_clamped = closed_over ? FIG_MAX : closed_sum[FIG_W-1:0];

  // SEARCH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PH_IDLE;
      edge_q       <= {EDGE_W{1'b0}};
      step_q       <= FIRST_STEP;
      code_q       <= {CODE_W{1'b0}};
      upper_q      <= {EYES{UPPER_START}};
      lower_q      <= {EYES{LOWER_START}};
      worst_q      <= 2'd0;
      hits_saved_q <= {HIT_W{1'b0}};
      closed_q     <= {FIG_W{1'b0}};
      below_q      <= {CODE_W{1'b0}};
    end else if (abort) begin
      phase_q <= PH_IDLE;
    end else if (start) begin
      phase_q  <= PH_SEARCH;
      edge_q   <= {EDGE_W{1'b0}};
      step_q   <= FIRST_STEP;
      code_q   <= UPPER_FIRST_CODE;
      upper_q  <= {EYES{UPPER_START}};
      lower_q  <= {EYES{LOWER_START}};
      closed_q <= {FIG_W{1'b0}};
    end else begin
      case (phase_q)
        PH_SEARCH: begin
          if (step_done) begin
            if (is_lower) begin
              lower_q[eye*CODE_W+:CODE_W] <= edge_next;
            end else begin
              upper_q[eye*CODE_W+:CODE_W] <= edge_next;
            end
            if (!last_step) begin
              step_q <= step_q - 1'b1;
              code_q <= is_lower ? edge_next - half_step : edge_next + half_step;
            end else if (!last_search) begin
              edge_q <= edge_q + 1'b1;
              step_q <= FIRST_STEP;
              code_q <= is_lower ? UPPER_FIRST_CODE : LOWER_FIRST_CODE;
            end else if (closed_needed) begin
              phase_q <= PH_CLOSED_UPPER;
              worst_q <= closed_worst;
              code_q  <= closed_above;
              below_q <= closed_below;
            end else begin
              phase_q <= PH_PUBLISH;
            end
          end
        end
        PH_CLOSED_UPPER: begin
          if (step_done) begin
            phase_q      <= PH_CLOSED_LOWER;
            code_q       <= below_q;
            hits_saved_q <= hit_total;
          end
        end
        PH_CLOSED_LOWER: begin
          if (step_done) begin
            phase_q  <= PH_PUBLISH;
            closed_q <= closed_clamped;
          end
        end
        PH_PUBLISH: begin
          phase_q <= PH_IDLE;
        end
        default: begin
          phase_q <= PH_IDLE;
        end
      endcase
    end
  end

  // PUBLISH
  // An abort in the publish cycle also drops the results and the done pulse.
  wire [HEIGHT_W-1:0] height2 = height2_keep;
  wire [1:0] final_worst = keep_worst;
  wire [HEIGHT_W-1:0] final_min = (final_worst == 2'd0) ? height0 :
      (final_worst == 2'd1) ? height1 : height2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      heights_q    <= {(EYES * HEIGHT_W) {1'b0}};
      min_q        <= {HEIGHT_W{1'b0}};
      worst_eye_q  <= 2'd0;
      closed_fig_q <= {FIG_W{1'b0}};
      edges_q      <= {(2 * EYES * CODE_W) {1'b0}};
    end else begin
      done_q <= (phase_q == PH_PUBLISH) & ~abort;
      if ((phase_q == PH_PUBLISH) && !abort) begin
        heights_q    <= {height2, height1, height0};
        min_q        <= final_min;
        worst_eye_q  <= final_worst;
        closed_fig_q <= closed_q;
        edges_q      <= {lower2, upper2, lower1, upper1, lower0, upper0};
      end
    end
  end

  // OUTPUTS
  assign code = code_q;
  assign class_level = (phase_q == PH_CLOSED_UPPER) ? worst_q + 2'd1 :
      (phase_q == PH_CLOSED_LOWER) ? worst_q : eye + {1'b0, ~is_lower};
  assign hit_err = (phase_q == PH_CLOSED_UPPER) ? 1'b0 :
      (phase_q == PH_CLOSED_LOWER) ? 1'b1 : is_lower;
  assign more = ((phase_q == PH_SEARCH) & ~(last_search & ~closed_needed)) |
      (phase_q == PH_CLOSED_UPPER);
  assign busy = (phase_q != PH_IDLE);
  assign done = done_q;
  assign heights = heights_q;
  assign min_height = min_q;
  assign worst_eye = worst_eye_q;
  assign closed_fig = closed_fig_q;
  assign edges = edges_q;

endmodule
