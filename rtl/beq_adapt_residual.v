// Update sum of c(+1) on the residual, -se*r over the sampled lanes, in carry-save form.
module beq_adapt_residual #(
    parameter integer GROUPS = 7
) (
    rows,
    levels,
    negative,
    sum
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEVELS = 4;  // level indices of the previous decision
  localparam integer SUM_W = BEQ_RESID_GRAD_W;
  localparam integer COUNT_W = $clog2(GROUPS + 1);
  localparam integer OPERANDS = GROUPS + 1;  // the lane terms and the count of their plus ones

  // r of each sampled lane for the previous level indices 3 down to 0
  input wire [GROUPS*LEVELS*BEQ_RESID_W-1:0] rows;
  input wire [BEQ_DEC_W*GROUPS-1:0] levels;
  input wire [GROUPS-1:0] negative;  // error signs of the sampled lanes
  output wire [SUM_W-1:0] sum;

  // OPERANDS PER LEVEL
  // Each level of the tree turns every three operands into two and passes
  // the rest on, so the count of plus ones, which comes last, joins late.
  function integer operands_at(input integer level);
    integer step;
    integer count;
    begin
      count = OPERANDS;
      for (step = 0; step < level; step = step + 1) begin
        count = 2 * (count / 3) + count % 3;
      end
      operands_at = count;
    end
  endfunction

  function integer depth_of(input integer count);
    integer level;
    integer left;
    begin
      level = 0;
      left  = count;
      while (left > 2) begin
        left  = 2 * (left / 3) + left % 3;
        level = level + 1;
      end
      depth_of = level;
    end
  endfunction

  localparam integer DEPTH = depth_of(OPERANDS);

  // LANE TERMS
  // -se*r is r where the error is negative, and otherwise the complement of
  // r, whose missing plus one is counted apart.
  wire [OPERANDS*SUM_W-1:0] terms;
  reg [COUNT_W-1:0] plus_ones;
  integer lane;

  always @(*) begin
    plus_ones = {COUNT_W{1'b0}};
    for (lane = 0; lane < GROUPS; lane = lane + 1) begin
      plus_ones = plus_ones + {{(COUNT_W - 1) {1'b0}}, ~negative[lane]};
    end
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_term
      wire [LEVELS*BEQ_RESID_W-1:0] row = rows[group*LEVELS*BEQ_RESID_W+:LEVELS*BEQ_RESID_W];
      wire [BEQ_DEC_W-1:0] level = levels[group*BEQ_DEC_W+:BEQ_DEC_W];
      wire [BEQ_RESID_W-1:0] picked = row[level*BEQ_RESID_W+:BEQ_RESID_W];
      wire [BEQ_RESID_W-1:0] term = picked ^ {BEQ_RESID_W{~negative[group]}};
      assign terms[group*SUM_W+:SUM_W] = {{(SUM_W - BEQ_RESID_W) {term[BEQ_RESID_W-1]}}, term};
    end
  endgenerate

  assign terms[GROUPS*SUM_W+:SUM_W] = {{(SUM_W - COUNT_W) {1'b0}}, plus_ones};

  // CARRY-SAVE TREE
  // Full adders without carry propagation, modulo 2^SUM_W, which holds the
  // sum. Level 0 is the operands. Every level is kept, because synthesis
  // would otherwise merge the tree into one chain of adders as long as the
  // one written before it.
  function integer base_of(input integer level);
    integer step;
    integer offset;
    begin
      offset = 0;
      for (step = 0; step < level; step = step + 1) begin
        offset = offset + operands_at(step) * SUM_W;
      end
      base_of = offset;
    end
  endfunction

  wire [base_of(DEPTH+1)-1:0] node;

  assign node[0+:OPERANDS*SUM_W] = terms;

  genvar level;
  genvar index;
  generate
    for (level = 1; level <= DEPTH; level = level + 1) begin : g_level
      localparam integer PREV_COUNT = operands_at(level - 1);
      localparam integer TRIPLES = PREV_COUNT / 3;
      localparam integer PREV_BASE = base_of(level - 1);
      localparam integer BASE = base_of(level);

      for (index = 0; index < TRIPLES; index = index + 1) begin : g_triple
        wire [SUM_W-1:0] a = node[PREV_BASE+(3*index)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] b = node[PREV_BASE+(3*index+1)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] c = node[PREV_BASE+(3*index+2)*SUM_W+:SUM_W];
        // The carry out of the top bit falls outside the sum.
        (* keep *) wire [SUM_W-1:0] parity = a ^ b ^ c;
        (* keep *) wire [SUM_W-2:0] majority = (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) |
            (b[SUM_W-2:0] & c[SUM_W-2:0]);
        assign node[BASE+(2*index)*SUM_W+:SUM_W]   = parity;
        assign node[BASE+(2*index+1)*SUM_W+:SUM_W] = {majority, 1'b0};
      end

      for (index = 3 * TRIPLES; index < PREV_COUNT; index = index + 1) begin : g_pass
        assign node[BASE+(2*TRIPLES+index-3*TRIPLES)*SUM_W+:SUM_W] = node[PREV_BASE+index*SUM_W+:SUM_W];
      end
    end
  endgenerate

  // FINAL ADD
  // Carry select: the upper half is added for both carries out of the lower
  // half, which then only picks one.
  localparam integer LAST = base_of(DEPTH);
  localparam integer LOW_W = SUM_W / 2;
  localparam integer HIGH_W = SUM_W - LOW_W;

  wire [SUM_W-1:0] first = node[LAST+:SUM_W];
  wire [SUM_W-1:0] second = node[LAST+SUM_W+:SUM_W];

  (* keep *) wire [LOW_W:0] low = {1'b0, first[LOW_W-1:0]} + {1'b0, second[LOW_W-1:0]};
  (* keep *) wire [HIGH_W-1:0] high = first[SUM_W-1:LOW_W] + second[SUM_W-1:LOW_W];
  (* keep *) wire [HIGH_W-1:0] high_carried = first[SUM_W-1:LOW_W] + second[SUM_W-1:LOW_W] + 1'b1;

  assign sum = {low[LOW_W] ? high_carried : high, low[LOW_W-1:0]};

endmodule
