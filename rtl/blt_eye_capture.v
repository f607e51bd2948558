// Eye monitor lane-group capture and per-lane classification.
module blt_eye_capture (
    input  wire         clk,
    input  wire         test_en,
    input  wire [223:0] afe_dec,
    input  wire [111:0] afe_err,
    input  wire [ 13:0] group_enable,
    input  wire [ 13:0] group_mask,
    input  wire         word_valid,    // the captured word is one the dwell counts
    input  wire [  1:0] class_level,
    input  wire         hit_err,       // error bit of a hit
    output wire [111:0] class_bits,
    output wire [111:0] hit_bits
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_frame.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP_SYM_W = EYE_GROUP_LANES * SYM_W;

  genvar group;
  genvar lane;
  generate
    for (group = 0; group < EYE_GROUPS; group = group + 1) begin : g_group
      wire group_clk;
      reg [GROUP_SYM_W-1:0] dec_q;
      reg [EYE_GROUP_LANES-1:0] err_q;
      wire group_live = word_valid & group_mask[group];

      blt_clock_gate u_gate (
          .clk    (clk),
          .enable (group_enable[group]),
          .test_en(test_en),
          .gclk   (group_clk)
      );

      // CAPTURE
      always @(posedge group_clk) begin
        dec_q <= afe_dec[group*GROUP_SYM_W+:GROUP_SYM_W];
        err_q <= afe_err[group*EYE_GROUP_LANES+:EYE_GROUP_LANES];
      end

      // CLASSIFY
      // A masked group's flops are never clocked and hold unknown data, so the
      // mask and the valid flag are applied here rather than at the capture.
      for (lane = 0; lane < EYE_GROUP_LANES; lane = lane + 1) begin : g_lane
        wire in_class = group_live & (dec_q[lane*SYM_W+:SYM_W] == class_level);
        assign class_bits[group*EYE_GROUP_LANES+lane] = in_class;
        assign hit_bits[group*EYE_GROUP_LANES+lane]   = in_class & (err_q[lane] == hit_err);
      end
    end
  endgenerate

endmodule
