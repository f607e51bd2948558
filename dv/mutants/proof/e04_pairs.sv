module e04_pairs (
    input wire        clk,
    input wire [127:0] distance_in,
    input wire [ 39:0] metric_in,
    input wire [127:0] path_in
);

  // LOADED FLAGS
  // The step has no reset and no feedback, so its flops hold the inputs of
  // the last two edges. Outputs are compared from the second edge on, when
  // both copies have loaded them from the same inputs.
  reg [1:0] edges = 2'd0;

  always @(posedge clk) if (edges != 2'd2) edges <= edges + 2'd1;

  // EVERY STEP OF A WINDOW
  genvar step;
  generate
    for (step = 0; step < 32; step = step + 1) begin : g_step
      wire [ 39:0] gold_metric, metric;
      wire [127:0] gold_path, path;

      beq_acs_gold #(
          .STEP(step)
      ) u_gold (
          .clk        (clk),
          .distance_in(distance_in),
          .metric_in  (metric_in),
          .path_in    (path_in),
          .metric_q   (gold_metric),
          .path_out   (gold_path)
      );

      beq_acs #(
          .STEP(step)
      ) u_changed (
          .clk        (clk),
          .distance_in(distance_in),
          .metric_in  (metric_in),
          .path_in    (path_in),
          .metric_q   (metric),
          .path_out   (path)
      );

      always @* begin
        if (edges == 2'd2) begin
          assert (metric == gold_metric);
          assert (path == gold_path);
        end
      end
    end
  endgenerate

endmodule
