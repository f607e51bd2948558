// Signed pairwise adder tree, pipelined, with odd leftovers passed to the next level.
module beq_adder_tree #(
    parameter integer        INPUTS     = 8,
    parameter integer        IN_W       = 15,
    parameter integer        LEVELS     = 3,             // at least clog2(INPUTS)
    parameter         [31:0] REG_LEVELS = 32'b101,       // bit k-1 set: level k output registered
    parameter integer        OUT_W      = IN_W + LEVELS
) (
    input  wire                          clk,
    input  wire signed [INPUTS*IN_W-1:0] in_bus,
    output wire signed [      OUT_W-1:0] sum
);

  // LEVEL GEOMETRY
  function integer nodes_at;
    input integer level;
    integer step;
    integer count;
    begin
      count = INPUTS;
      for (step = 0; step < level; step = step + 1) begin
        count = (count + 1) / 2;
      end
      nodes_at = count;
    end
  endfunction

  // Level k holds nodes of IN_W + k bits, packed one level after another.
  function integer base_of;
    input integer level;
    integer step;
    integer offset;
    begin
      offset = 0;
      for (step = 0; step < level; step = step + 1) begin
        offset = offset + nodes_at(step) * (IN_W + step);
      end
      base_of = offset;
    end
  endfunction

  localparam integer NODE_BITS = base_of(LEVELS + 1);

  // BUILD CHECK
  generate
    if ((INPUTS < 1) || (nodes_at(
            LEVELS
        ) != 1) || (OUT_W != IN_W + LEVELS)) begin : g_levels_illegal
      beq_param_error_LEVELS_too_few_for_INPUTS u_param_error ();
    end
  endgenerate

  wire [NODE_BITS-1:0] node;

  assign node[base_of(1)-1:0] = in_bus;

  // LEVELS
  genvar level;
  genvar index;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer PREV_COUNT = nodes_at(level - 1);
      localparam integer COUNT = nodes_at(level);
      localparam integer PREV_W = IN_W + level - 1;
      localparam integer NODE_W = IN_W + level;
      localparam integer PREV_BASE = base_of(level - 1);
      localparam integer BASE = base_of(level);

      wire [COUNT*NODE_W-1:0] level_sum;

      for (index = 0; index < COUNT; index = index + 1) begin : g_node
        wire signed [PREV_W-1:0] first = node[PREV_BASE+2*index*PREV_W+:PREV_W];
        if (2 * index + 1 < PREV_COUNT) begin : g_pair
          wire signed [PREV_W-1:0] second = node[PREV_BASE+(2*index+1)*PREV_W+:PREV_W];
          assign level_sum[index*NODE_W+:NODE_W] = {first[PREV_W-1], first} + {second[PREV_W-1], second};
        end else begin : g_leftover
          assign level_sum[index*NODE_W+:NODE_W] = {first[PREV_W-1], first};
        end
      end

      if (REG_LEVELS[level-1]) begin : g_reg
        reg [COUNT*NODE_W-1:0] level_q;
        always @(posedge clk) begin
          level_q <= level_sum;
        end
        assign node[BASE+:COUNT*NODE_W] = level_q;
      end else begin : g_comb
        assign node[BASE+:COUNT*NODE_W] = level_sum;
      end
    end
  endgenerate

  assign sum = node[base_of(LEVELS)+:OUT_W];

endmodule
