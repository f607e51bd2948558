module e30_offset #(
    parameter integer CHECK = 0  // 0: common offset, 1: spread of the metrics
) (
    clk,
    distance_in,
    base,
    above_base,
    offset,
    path_in
);

  `include "beq_defs.vh"

  localparam integer CLIP_W = $clog2(BEQ_DIFF_MAX + 1);
  localparam integer DISTANCE_BUS_W = BEQ_STATES * BEQ_STATES * CLIP_W;

  input wire clk;
  input wire [DISTANCE_BUS_W-1:0] distance_in;
  input wire [9:0] base;
  input wire [31:0] above_base;
  input wire [9:0] offset;
  input wire [127:0] path_in;

  // METRIC VECTORS OF A WINDOW
  // Every metric vector that a step takes is a base plus four 8-bit terms,
  // modulo 2^10. A window starts with all four terms 0, and the spread
  // check shows that a step maps such a vector to another one, with the
  // new base at the smallest old term. Only such vectors make the modular
  // compares an order, because the terms of two candidates then differ by
  // at most 510.
  function automatic [39:0] spread(input [9:0] start, input [31:0] terms);
    integer state;
    begin
      for (state = 0; state < 4; state = state + 1) spread[state*10+:10] = start + {2'b00, terms[state*8+:8]};
    end
  endfunction

  function automatic [7:0] smallest(input [31:0] terms);
    integer state;
    begin
      smallest = terms[7:0];
      for (state = 1; state < 4; state = state + 1) if (terms[state*8+:8] < smallest) smallest = terms[state*8+:8];
    end
  endfunction

  // The step has no reset and no feedback, so its flops hold the inputs of
  // the last two edges, and the outputs are checked from the second edge on.
  reg [1:0] edges = 2'd0;
  reg [9:0] offset_q;
  reg [7:0] smallest_q;

  always @(posedge clk) begin
    if (edges != 2'd2) edges <= edges + 2'd1;
    offset_q   <= offset;
    smallest_q <= smallest(above_base);
  end

  // EVERY STEP OF A WINDOW
  genvar step;
  genvar state;
  generate
    for (step = 0; step < 32; step = step + 1) begin : g_step
      wire [ 39:0] metric;
      wire [127:0] path;

      if (CHECK == 0) begin : g_offset
        // COMMON OFFSET
        // A second copy takes the same distances and paths and every metric
        // higher by one free offset. Its metrics stay higher by that offset
        // and its decisions are the same.
        wire [ 39:0] shifted;
        wire [127:0] shifted_path;

        beq_acs #(
            .STEP(step)
        ) u_base (
            .clk        (clk),
            .distance_in(distance_in),
            .metric_in  (spread(base, above_base)),
            .path_in    (path_in),
            .metric_q   (metric),
            .path_out   (path)
        );

        beq_acs #(
            .STEP(step)
        ) u_shifted (
            .clk        (clk),
            .distance_in(distance_in),
            .metric_in  (spread(base + offset, above_base)),
            .path_in    (path_in),
            .metric_q   (shifted),
            .path_out   (shifted_path)
        );

        for (state = 0; state < 4; state = state + 1) begin : g_state
          always @* if (edges == 2'd2) assert (shifted[state*10+:10] == metric[state*10+:10] + offset_q);
        end

        always @* if (edges == 2'd2) assert (shifted_path == path);
      end else begin : g_spread
        // SPREAD
        // With base 0, every new metric lies from the smallest old term to
        // 255 above it. The squares are cut, so this holds for any 8-bit
        // branch metrics. The offset check carries it to any base.
        beq_acs #(
            .STEP(step)
        ) u_base (
            .clk        (clk),
            .distance_in(distance_in),
            .metric_in  (spread(10'd0, above_base)),
            .path_in    (path_in),
            .metric_q   (metric),
            .path_out   (path)
        );

        for (state = 0; state < 4; state = state + 1) begin : g_state
          wire [9:0] above_floor = metric[state*10+:10] - {2'b00, smallest_q};

          always @* if (edges == 2'd2) assert (above_floor < 10'd256);
        end
      end
    end
  endgenerate

endmodule
