// Parallel prefix composition of the per-lane decision maps of a word.
module beq_dfe_prefix #(
    parameter integer        COUNT      = 112,
    parameter integer        LEVELS     = 7,            // at least clog2(COUNT)
    parameter         [31:0] REG_LEVELS = 32'b1000100,  // bit k-1 set: level k output registered
    parameter integer        MAP_W      = 8
) (
    input  wire                   clk,
    input  wire [COUNT*MAP_W-1:0] maps,
    output wire [COUNT*MAP_W-1:0] prefix
);

  localparam integer INDEX_W = MAP_W / 4;

  // BUILD CHECK
  generate
    if ((COUNT < 1) || ((1 << LEVELS) < COUNT) || (MAP_W != 4 * INDEX_W)) begin : g_levels_illegal
      beq_param_error_LEVELS_too_few_for_COUNT u_param_error ();
    end
  endgenerate

  // Entry p of the result is later[earlier[p]]: the earlier map runs first.
  function [MAP_W-1:0] compose;
    input [MAP_W-1:0] later;
    input [MAP_W-1:0] earlier;
    integer entry;
    reg [INDEX_W-1:0] middle;
    begin
      for (entry = 0; entry < 4; entry = entry + 1) begin
        middle = earlier[entry*INDEX_W+:INDEX_W];
        compose[entry*INDEX_W+:INDEX_W] = later[middle*INDEX_W+:INDEX_W];
      end
    end
  endfunction

  wire [(LEVELS+1)*COUNT*MAP_W-1:0] node;

  assign node[COUNT*MAP_W-1:0] = maps;

  // LEVELS
  // At level k every lane in the upper half of a block of 2^k lanes takes the
  // prefix of the last lane of the lower half. Lanes past COUNT are absent, so
  // a short last block composes only the lanes it has.
  genvar level;
  genvar lane;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer HALF = 1 << (level - 1);
      localparam integer PREV_BASE = (level - 1) * COUNT * MAP_W;
      localparam integer BASE = level * COUNT * MAP_W;

      wire [COUNT*MAP_W-1:0] level_map;

      for (lane = 0; lane < COUNT; lane = lane + 1) begin : g_lane
        wire [MAP_W-1:0] own = node[PREV_BASE+lane*MAP_W+:MAP_W];
        if ((lane / HALF) % 2 == 1) begin : g_join
          localparam integer PARTNER = (lane / HALF) * HALF - 1;
          wire [MAP_W-1:0] earlier = node[PREV_BASE+PARTNER*MAP_W+:MAP_W];
          assign level_map[lane*MAP_W+:MAP_W] = compose(own, earlier);
        end else begin : g_pass
          assign level_map[lane*MAP_W+:MAP_W] = own;
        end
      end

      if (REG_LEVELS[level-1]) begin : g_reg
        reg [COUNT*MAP_W-1:0] level_q;
        always @(posedge clk) begin
          level_q <= level_map;
        end
        assign node[BASE+:COUNT*MAP_W] = level_q;
      end else begin : g_comb
        assign node[BASE+:COUNT*MAP_W] = level_map;
      end
    end
  endgenerate

  assign prefix = node[LEVELS*COUNT*MAP_W+:COUNT*MAP_W];

endmodule
