// Pipelined pairwise adder tree with odd leftovers carried into the next level.
module blt_adder_tree #(
    parameter integer        INPUTS     = 112,
    parameter integer        IN_W       = 1,
    parameter integer        LEVELS     = 7,             // at least clog2(INPUTS)
    parameter         [31:0] REG_LEVELS = 32'b1010100,   // bit k-1 set: level k output registered
    parameter integer        OUT_W      = IN_W + LEVELS
) (
    input  wire                   clk,
    input  wire [INPUTS*IN_W-1:0] in_bus,
    output wire [      OUT_W-1:0] sum
);

  // LEVEL GEOMETRY
  function integer level_count;
    input integer level;
    integer step;
    integer count;
    begin
      count = INPUTS;
      for (step = 0; step < level; step = step + 1) begin
        count = (count + 1) >> 1;
      end
      level_count = count;
    end
  endfunction

  // Bit offset of a level in the flat node bus, level k holding nodes of IN_W + k bits.
  function integer level_offset;
    input integer level;
    integer step;
    integer offset;
    begin
      offset = 0;
      for (step = 0; step < level; step = step + 1) begin
        offset = offset + level_count(step) * (IN_W + step);
      end
      level_offset = offset;
    end
  endfunction

  localparam integer NODE_BITS = level_offset(LEVELS + 1);

  // BUILD CHECK
  generate
    if (level_count(LEVELS) != 1) begin : g_illegal_levels
      // Elaboration stops on this missing module, which names the parameter.
      blt_illegal_parameter_LEVELS u_illegal ();
    end
  endgenerate

  wire [NODE_BITS-1:0] node;

  assign node[level_offset(1)-1:0] = in_bus;

  // LEVELS
  genvar level;
  genvar index;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer PREV_COUNT = level_count(level - 1);
      localparam integer COUNT = level_count(level);
      localparam integer PREV_W = IN_W + level - 1;
      localparam integer NODE_W = IN_W + level;
      localparam integer PREV_BASE = level_offset(level - 1);
      localparam integer BASE = level_offset(level);

      wire [COUNT*NODE_W-1:0] level_sum;

      for (index = 0; index < COUNT; index = index + 1) begin : g_node
        wire [PREV_W-1:0] left = node[PREV_BASE+2*index*PREV_W+:PREV_W];
        if (2 * index + 1 < PREV_COUNT) begin : g_pair
          wire [PREV_W-1:0] right = node[PREV_BASE+(2*index+1)*PREV_W+:PREV_W];
          assign level_sum[index*NODE_W+:NODE_W] = {1'b0, left} + {1'b0, right};
        end else begin : g_leftover
          assign level_sum[index*NODE_W+:NODE_W] = {1'b0, left};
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

  assign sum = node[level_offset(LEVELS)+:OUT_W];

endmodule
