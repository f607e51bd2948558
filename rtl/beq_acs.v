// One add-compare-select step of the MLSD trellis with its survivor exchange.
module beq_acs #(
    parameter integer STEP = 31
) (
    clk,
    distance_in,
    metric_in,
    path_in,
    metric_q,
    path_out
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // State metrics are kept modulo 2^METRIC_W. A surviving metric is never more
  // than one branch metric above the smallest, so a difference of two
  // candidates fits in METRIC_W signed bits and its sign is exact.
  localparam integer CLIP_W = $clog2(BEQ_DIFF_MAX + 1);
  localparam integer SQUARE_W = 2 * CLIP_W;
  localparam integer BRANCH_MAX = (BEQ_DIFF_MAX * BEQ_DIFF_MAX) >> BEQ_BM_SHIFT;
  localparam integer METRIC_W = $clog2(2 * BRANCH_MAX + 1) + 1;
  localparam integer DISTANCE_BUS_W = BEQ_STATES * BEQ_STATES * CLIP_W;
  localparam integer METRIC_BUS_W = BEQ_STATES * METRIC_W;
  localparam integer PATH_W = BEQ_BLOCK * BEQ_DEC_W;
  localparam integer PATH_BUS_W = BEQ_STATES * PATH_W;
  localparam integer PAIR_BUS_W = BEQ_STATES * BEQ_STATES;

  input wire clk;
  input wire [DISTANCE_BUS_W-1:0] distance_in;  // p to q at index q*STATES+p
  input wire [METRIC_BUS_W-1:0] metric_in;
  input wire [PATH_BUS_W-1:0] path_in;  // position i is step WARMUP+i
  output reg [METRIC_BUS_W-1:0] metric_q;
  output wire [PATH_BUS_W-1:0] path_out;

  reg [DISTANCE_BUS_W-1:0] distance_q;

  always @(posedge clk) begin
    distance_q <= distance_in;
  end

  genvar q;
  genvar p;
  genvar j;
  genvar i;
  generate
    for (q = 0; q < BEQ_STATES; q = q + 1) begin : g_state
      wire [METRIC_W*BEQ_STATES-1:0] branch;
      wire [METRIC_W*BEQ_STATES-1:0] candidate;
      wire [PAIR_BUS_W-1:0] no_later;  // [p*STATES+j]: candidate p <= candidate j
      reg [BEQ_STATES-1:0] wins;
      reg [METRIC_W-1:0] metric_next;
      reg [PATH_W-1:0] path_next;
      reg [BEQ_DEC_W-1:0] choice;

      // SQUARE AND ADD
      for (p = 0; p < BEQ_STATES; p = p + 1) begin : g_add
        wire [  CLIP_W-1:0] distance = distance_q[(q*BEQ_STATES+p)*CLIP_W+:CLIP_W];
        // The metric drops the low bits of the square.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SQUARE_W-1:0] square = distance * distance;
        /* verilator lint_on UNUSEDSIGNAL */
        assign branch[p*METRIC_W+:METRIC_W] = {
          {(METRIC_W - BEQ_BM_W) {1'b0}}, square[BEQ_BM_SHIFT+:BEQ_BM_W]
        };
        assign candidate[p*METRIC_W+:METRIC_W] = metric_in[p*METRIC_W+:METRIC_W] +
            branch[p*METRIC_W+:METRIC_W];
      end

      // COMPARE
      for (p = 0; p < BEQ_STATES; p = p + 1) begin : g_first
        for (j = 0; j < BEQ_STATES; j = j + 1) begin : g_second
          if (j > p) begin : g_pair
            wire [METRIC_W-1:0] difference = candidate[j*METRIC_W+:METRIC_W] -
                candidate[p*METRIC_W+:METRIC_W];
            assign no_later[p*BEQ_STATES+j] = ~difference[METRIC_W-1];
          end else begin : g_none
            assign no_later[p*BEQ_STATES+j] = 1'b0;
          end
        end
      end

      // SELECT
      // Ties go to the smaller previous state, so exactly one bit of wins is set.
      integer first;
      integer second;
      always @(*) begin
        for (first = 0; first < BEQ_STATES; first = first + 1) begin
          wins[first] = 1'b1;
          for (second = 0; second < BEQ_STATES; second = second + 1) begin
            if (second < first) begin
              wins[first] = wins[first] & ~no_later[second*BEQ_STATES+first];
            end else if (second > first) begin
              wins[first] = wins[first] & no_later[first*BEQ_STATES+second];
            end
          end
        end
      end

      integer source;
      always @(*) begin
        metric_next = {METRIC_W{1'b0}};
        path_next   = {PATH_W{1'b0}};
        choice      = {BEQ_DEC_W{1'b0}};
        for (source = 0; source < BEQ_STATES; source = source + 1) begin
          metric_next = metric_next | ({METRIC_W{wins[source]}} &
              candidate[source*METRIC_W+:METRIC_W]);
          path_next = path_next | ({PATH_W{wins[source]}} & path_in[source*PATH_W+:PATH_W]);
          choice = choice | ({BEQ_DEC_W{wins[source]}} & source[BEQ_DEC_W-1:0]);
        end
      end

      always @(posedge clk) begin
        metric_q[q*METRIC_W+:METRIC_W] <= metric_next;
      end

      // SURVIVOR EXCHANGE
      // Only the positions of steps before this one hold decisions. The others
      // are tied to zero and cost no register.
      for (i = 0; i < BEQ_BLOCK; i = i + 1) begin : g_position
        if (BEQ_WARMUP + i == STEP - 1) begin : g_append
          reg [BEQ_DEC_W-1:0] decision_q;
          always @(posedge clk) begin
            decision_q <= choice;
          end
          assign path_out[q*PATH_W+i*BEQ_DEC_W+:BEQ_DEC_W] = decision_q;
        end else if (BEQ_WARMUP + i < STEP - 1) begin : g_shift
          reg [BEQ_DEC_W-1:0] decision_q;
          always @(posedge clk) begin
            decision_q <= path_next[i*BEQ_DEC_W+:BEQ_DEC_W];
          end
          assign path_out[q*PATH_W+i*BEQ_DEC_W+:BEQ_DEC_W] = decision_q;
        end else begin : g_empty
          assign path_out[q*PATH_W+i*BEQ_DEC_W+:BEQ_DEC_W] = {BEQ_DEC_W{1'b0}};
        end
      end
    end
  endgenerate

endmodule
