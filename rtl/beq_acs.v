// One add-compare-select step of the MLSD trellis with its survivor exchange.
module beq_acs #(
    parameter integer STEP = 31
) (
    clk,
    branch_in,
    metric_in,
    path_in,
    metric_q,
    path_out
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BRANCH_BUS_W = BEQ_STATES * BEQ_STATES * BEQ_BM_W;
  localparam integer METRIC_BUS_W = BEQ_STATES * BEQ_PM_W;
  localparam integer PATH_W = BEQ_BLOCK * BEQ_DEC_W;
  localparam integer PATH_BUS_W = BEQ_STATES * PATH_W;
  localparam integer COMPARE_W = BEQ_PM_W + 2;
  localparam integer PAIR_BUS_W = BEQ_STATES * BEQ_STATES;

  input wire clk;
  input wire [BRANCH_BUS_W-1:0] branch_in;  // p to q at index q*STATES+p
  input wire [METRIC_BUS_W-1:0] metric_in;
  input wire [PATH_BUS_W-1:0] path_in;  // position i is step WARMUP+i
  output reg [METRIC_BUS_W-1:0] metric_q;
  output wire [PATH_BUS_W-1:0] path_out;

  reg [BRANCH_BUS_W-1:0] branch_q;

  always @(posedge clk) begin
    branch_q <= branch_in;
  end

  genvar q;
  genvar p;
  genvar j;
  genvar i;
  generate
    for (q = 0; q < BEQ_STATES; q = q + 1) begin : g_state
      wire [BEQ_PM_W*BEQ_STATES-1:0] candidate;
      wire [PAIR_BUS_W-1:0] no_later;  // [p*STATES+j]: candidate p <= candidate j
      reg [BEQ_STATES-1:0] wins;
      reg [BEQ_PM_W-1:0] metric_next;
      reg [PATH_BUS_W/BEQ_STATES-1:0] path_next;
      reg [BEQ_DEC_W-1:0] choice;

      // ADD
      for (p = 0; p < BEQ_STATES; p = p + 1) begin : g_add
        assign candidate[p*BEQ_PM_W+:BEQ_PM_W] = metric_in[p*BEQ_PM_W+:BEQ_PM_W] +
            {{(BEQ_PM_W - BEQ_BM_W) {1'b0}}, branch_q[(q*BEQ_STATES+p)*BEQ_BM_W+:BEQ_BM_W]};
      end

      // COMPARE
      // The sign of (metric j + branch j) - (metric p + branch p) is taken from a
      // carry-save sum of the four operands, so it does not wait for the adds.
      for (p = 0; p < BEQ_STATES; p = p + 1) begin : g_first
        for (j = 0; j < BEQ_STATES; j = j + 1) begin : g_second
          if (j > p) begin : g_pair
            wire [COMPARE_W-1:0] add_metric = {2'b00, metric_in[j*BEQ_PM_W+:BEQ_PM_W]};
            wire [COMPARE_W-1:0] add_branch = {
              {(COMPARE_W - BEQ_BM_W) {1'b0}}, branch_q[(q*BEQ_STATES+j)*BEQ_BM_W+:BEQ_BM_W]
            };
            wire [COMPARE_W-1:0] sub_metric = ~{2'b00, metric_in[p*BEQ_PM_W+:BEQ_PM_W]};
            wire [COMPARE_W-1:0] sub_branch = ~{
              {(COMPARE_W - BEQ_BM_W) {1'b0}}, branch_q[(q*BEQ_STATES+p)*BEQ_BM_W+:BEQ_BM_W]
            };
            wire [COMPARE_W-1:0] sum_first = add_metric ^ add_branch ^ sub_metric;
            wire [COMPARE_W-2:0] carry_first = (add_metric[COMPARE_W-2:0] &
                add_branch[COMPARE_W-2:0]) | (add_metric[COMPARE_W-2:0] &
                sub_metric[COMPARE_W-2:0]) | (add_branch[COMPARE_W-2:0] &
                sub_metric[COMPARE_W-2:0]);
            wire [COMPARE_W-1:0] shift_first = {carry_first, 1'b1};
            wire [COMPARE_W-1:0] sum_second = sum_first ^ shift_first ^ sub_branch;
            wire [COMPARE_W-2:0] carry_second = (sum_first[COMPARE_W-2:0] &
                shift_first[COMPARE_W-2:0]) | (sum_first[COMPARE_W-2:0] &
                sub_branch[COMPARE_W-2:0]) | (shift_first[COMPARE_W-2:0] &
                sub_branch[COMPARE_W-2:0]);
            wire [COMPARE_W-1:0] shift_second = {carry_second, 1'b1};
            wire [COMPARE_W-1:0] difference = sum_second + shift_second;
            assign no_later[p*BEQ_STATES+j] = ~difference[COMPARE_W-1];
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
        metric_next = {BEQ_PM_W{1'b0}};
        path_next   = {PATH_W{1'b0}};
        choice      = {BEQ_DEC_W{1'b0}};
        for (source = 0; source < BEQ_STATES; source = source + 1) begin
          metric_next = metric_next | ({BEQ_PM_W{wins[source]}} &
              candidate[source*BEQ_PM_W+:BEQ_PM_W]);
          path_next = path_next | ({PATH_W{wins[source]}} & path_in[source*PATH_W+:PATH_W]);
          choice = choice | ({BEQ_DEC_W{wins[source]}} & source[BEQ_DEC_W-1:0]);
        end
      end

      always @(posedge clk) begin
        metric_q[q*BEQ_PM_W+:BEQ_PM_W] <= metric_next;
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
