module e10_sign (
    input wire [ 8:0] sample,
    input wire [ 9:0] level,
    input wire [10:0] isi
);

  // TARGETS
  // Targets reach a step only through target_q of the MLSD, which loads the
  // rounded a*L + b*P and its tie bit at every edge of the gated clock, with
  // a = -3 or -1 and b = -3 to 3 for the eight stored transitions. L and P are
  // in quarter y LSBs. They are formed here from any level and ISI term in
  // the same way, so every rounded magnitude is at most 1536. A target flop
  // not loaded since power-up is not covered.
  wire signed [13:0] level_wide = {4'd0, level};
  wire signed [13:0] isi_wide = {{3{isi[10]}}, isi};
  wire [95:0] target;
  wire [7:0] tie;

  genvar next;
  genvar previous;
  generate
    for (next = 0; next < 2; next = next + 1) begin : g_next
      for (previous = 0; previous < 4; previous = previous + 1) begin : g_previous
        wire signed [13:0] exact = (2 * next - 3) * level_wide + (2 * previous - 3) * isi_wide;
        wire [13:0] rounded = exact + 14'd2;
        assign target[(next*4+previous)*12+:12] = rounded[13:2];
        assign tie[next*4+previous] = exact[1:0] == 2'b10;
      end
    end
  endgenerate

  // GOLD AND CHANGED DISTANCES
  wire [95:0] gold_distance, distance;

  beq_mlsd_branch_gold u_gold (
      .sample  (sample),
      .target  (target),
      .tie     (tie),
      .distance(gold_distance)
  );

  beq_mlsd_branch u_changed (
      .sample  (sample),
      .target  (target),
      .tie     (tie),
      .distance(distance)
  );

  always @* assert (distance == gold_distance);

endmodule
