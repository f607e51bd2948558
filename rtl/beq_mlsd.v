// Sliding-block PAM4 MLSD, one systolic trellis a window, behind one clock gate.
module beq_mlsd #(
    parameter integer LANES = 112
) (
    clk,
    rst_n,
    test_en,
    enable,
    y_data,
    y_level,
    y_isi,
    mlsd_dec
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WINDOWS = LANES / BEQ_BLOCK;
  localparam integer TRANSITIONS = BEQ_STATES * BEQ_STATES;
  localparam integer TARGET_W = ((BEQ_LEVEL_W + 2 > BEQ_ISI_W + 1) ?
      BEQ_LEVEL_W + 2 : BEQ_ISI_W + 1) + 2;
  localparam integer HALF_TARGETS = TRANSITIONS / 2;
  localparam integer TARGET_BUS_W = HALF_TARGETS * TARGET_W;
  localparam integer CLIP_W = $clog2(BEQ_DIFF_MAX + 1);
  localparam integer DISTANCE_BUS_W = TRANSITIONS * CLIP_W;
  localparam integer BRANCH_MAX = (BEQ_DIFF_MAX * BEQ_DIFF_MAX) >> BEQ_BM_SHIFT;
  localparam integer METRIC_W = $clog2(2 * BRANCH_MAX + 1) + 1;  // modulo, as in beq_acs
  localparam integer METRIC_BUS_W = BEQ_STATES * METRIC_W;
  localparam integer PATH_W = BEQ_BLOCK * BEQ_DEC_W;
  localparam integer PATH_BUS_W = BEQ_STATES * PATH_W;
  localparam integer STAGES = WINDOWS * BEQ_WINDOW;

  // Edges from the input word to the decisions: one for the input registers,
  // one for the distances, one a step, one for the final state and one
  // for the output register.
  localparam integer OUTPUT_PAD = BEQ_LAT_MLSD - BEQ_LAT_FFE - BEQ_WINDOW - 4;

  input wire clk;
  // The unit holds datapath registers alone, so the reset is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire test_en;
  input wire enable;
  input wire [BEQ_Y_W*LANES-1:0] y_data;
  input wire [BEQ_LEVEL_W-1:0] y_level;
  input wire [BEQ_ISI_W-1:0] y_isi;
  output reg [BEQ_DEC_W*LANES-1:0] mlsd_dec;

  // SKEW LINE LENGTHS
  // A lane waits for the latest step that reads it: in a window of its own
  // word, as warm-up of the next word's first window or as depth of the
  // previous word's last window.
  function integer line_length(input integer lane);
    integer window;
    integer step;
    integer longest;
    begin
      longest = 0;
      for (window = 0; window < WINDOWS; window = window + 1) begin
        step = lane - BEQ_BLOCK * window + BEQ_WARMUP;
        if (step >= 0 && step < BEQ_WINDOW && step > longest) begin
          longest = step;
        end
      end
      step = lane - LANES + BEQ_WARMUP;
      if (step >= 0 && step + 1 > longest) begin
        longest = step + 1;
      end
      step = lane + LANES - BEQ_BLOCK * (WINDOWS - 1) + BEQ_WARMUP;
      if (step < BEQ_WINDOW && step - 1 > longest) begin
        longest = step - 1;
      end
      line_length = longest + 1;
    end
  endfunction

  function integer line_base(input integer lane);
    integer other;
    begin
      line_base = 0;
      for (other = 0; other < lane; other = other + 1) begin
        line_base = line_base + line_length(other);
      end
    end
  endfunction

  localparam integer SKEW_TOTAL = line_base(LANES);

  // CLOCK GATE
  wire gclk;

  blt_clock_gate u_gate (
      .clk    (clk),
      .enable (enable),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // SAMPLE SKEW
  // Delay d of a lane sits at line_base(lane) + d - 1.
  reg [BEQ_Y_W*SKEW_TOTAL-1:0] skew_q;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer LENGTH = line_length(lane);
      localparam integer BASE = line_base(lane);
      wire [BEQ_Y_W-1:0] sample = y_data[lane*BEQ_Y_W+:BEQ_Y_W];

      if (LENGTH == 1) begin : g_single
        always @(posedge gclk) begin
          skew_q[BASE*BEQ_Y_W+:BEQ_Y_W] <= sample;
        end
      end else begin : g_line
        always @(posedge gclk) begin
          skew_q[BASE*BEQ_Y_W+:LENGTH*BEQ_Y_W] <= {
            skew_q[BASE*BEQ_Y_W+:(LENGTH-1)*BEQ_Y_W], sample
          };
        end
      end
    end
  endgenerate

  // TARGETS
  // Half of the targets L*a + P*b travel with the word in quarter y LSBs, one
  // delay a step. The other half are their negatives.
  wire signed [TARGET_W-1:0] level = {{(TARGET_W - BEQ_LEVEL_W) {1'b0}}, y_level};
  wire signed [TARGET_W-1:0] isi = {{(TARGET_W - BEQ_ISI_W) {y_isi[BEQ_ISI_W-1]}}, y_isi};
  wire [TARGET_BUS_W-1:0] target_now;
  reg [TARGET_BUS_W*BEQ_WINDOW-1:0] target_q;

  genvar q;
  genvar p;
  generate
    for (q = 0; q < BEQ_STATES / 2; q = q + 1) begin : g_next
      for (p = 0; p < BEQ_STATES; p = p + 1) begin : g_previous
        localparam signed [TARGET_W-1:0] NEXT_AMPLITUDE = 2 * q - 3;
        localparam signed [TARGET_W-1:0] PREVIOUS_AMPLITUDE = 2 * p - 3;
        localparam integer INDEX = q * BEQ_STATES + p;
        assign target_now[INDEX*TARGET_W+:TARGET_W] = NEXT_AMPLITUDE * level +
            PREVIOUS_AMPLITUDE * isi;
      end
    end
  endgenerate

  always @(posedge gclk) begin
    target_q <= {target_q[0+:TARGET_BUS_W*(BEQ_WINDOW-1)], target_now};
  end

  // TRELLIS
  wire [METRIC_BUS_W*STAGES-1:0] metric_chain;  // [window*WINDOW+step]
  wire [  PATH_BUS_W*STAGES-1:0] path_chain;

  genvar step;
  genvar window;
  generate
    for (step = 0; step < BEQ_WINDOW; step = step + 1) begin : g_step
      wire [TARGET_BUS_W-1:0] target = target_q[step*TARGET_BUS_W+:TARGET_BUS_W];

      for (window = 0; window < WINDOWS; window = window + 1) begin : g_window
        localparam integer OFFSET = BEQ_BLOCK * window - BEQ_WARMUP + step;
        localparam integer SOURCE_LANE = (OFFSET < 0) ? OFFSET + LANES :
            ((OFFSET >= LANES) ? OFFSET - LANES : OFFSET);
        localparam integer DELAY = step + 1 + ((OFFSET < 0) ? 1 : 0) - ((OFFSET >= LANES) ? 1 : 0);
        localparam integer STAGE = window * BEQ_WINDOW + step;

        wire [BEQ_Y_W-1:0] sample;
        wire [DISTANCE_BUS_W-1:0] distance;
        wire [METRIC_BUS_W-1:0] metric_in;
        wire [PATH_BUS_W-1:0] path_in;

        assign sample = skew_q[(line_base(SOURCE_LANE)+DELAY-1)*BEQ_Y_W+:BEQ_Y_W];

        beq_mlsd_branch u_branch (
            .sample  (sample),
            .target  (target),
            .distance(distance)
        );

        // ADD COMPARE SELECT
        // Every state metric is 0 before the first step of a window.
        if (step == 0) begin : g_first
          assign metric_in = {METRIC_BUS_W{1'b0}};
          assign path_in   = {PATH_BUS_W{1'b0}};
        end else begin : g_chain
          assign metric_in = metric_chain[(STAGE-1)*METRIC_BUS_W+:METRIC_BUS_W];
          assign path_in   = path_chain[(STAGE-1)*PATH_BUS_W+:PATH_BUS_W];
        end

        beq_acs #(
            .STEP(step)
        ) u_acs (
            .clk        (gclk),
            .distance_in(distance),
            .metric_in  (metric_in),
            .path_in    (path_in),
            .metric_q   (metric_chain[STAGE*METRIC_BUS_W+:METRIC_BUS_W]),
            .path_out   (path_chain[STAGE*PATH_BUS_W+:PATH_BUS_W])
        );
      end
    end
  endgenerate

  // FINAL STATE AND DECISIONS
  generate
    for (window = 0; window < WINDOWS; window = window + 1) begin : g_decide
      localparam integer LAST = window * BEQ_WINDOW + BEQ_WINDOW - 1;
      wire [METRIC_BUS_W-1:0] final_metric = metric_chain[LAST*METRIC_BUS_W+:METRIC_BUS_W];
      wire [PATH_BUS_W-1:0] final_path = path_chain[LAST*PATH_BUS_W+:PATH_BUS_W];
      reg [BEQ_STATES-1:0] best;
      reg [PATH_W-1:0] decision_next;
      reg [PATH_W*(OUTPUT_PAD+1)-1:0] decision_q;

      // Ties go to the smaller state, so exactly one bit of best is set. Final
      // metrics lie within one branch metric of each other, so the sign of a
      // modulo difference orders them.
      integer state;
      integer other;
      reg [METRIC_W-1:0] difference;
      always @(*) begin
        difference = {METRIC_W{1'b0}};
        for (state = 0; state < BEQ_STATES; state = state + 1) begin
          best[state] = 1'b1;
          for (other = 0; other < BEQ_STATES; other = other + 1) begin
            if (other < state) begin
              difference = final_metric[state*METRIC_W+:METRIC_W] -
                  final_metric[other*METRIC_W+:METRIC_W];
              best[state] = best[state] & difference[METRIC_W-1];
            end else if (other > state) begin
              difference = final_metric[other*METRIC_W+:METRIC_W] -
                  final_metric[state*METRIC_W+:METRIC_W];
              best[state] = best[state] & ~difference[METRIC_W-1];
            end
          end
        end
      end

      integer source;
      always @(*) begin
        decision_next = {PATH_W{1'b0}};
        for (source = 0; source < BEQ_STATES; source = source + 1) begin
          decision_next = decision_next | ({PATH_W{best[source]}} &
              final_path[source*PATH_W+:PATH_W]);
        end
      end

      if (OUTPUT_PAD == 0) begin : g_no_pad
        always @(posedge gclk) begin
          decision_q <= decision_next;
        end
      end else begin : g_pad
        always @(posedge gclk) begin
          decision_q <= {decision_q[0+:PATH_W*OUTPUT_PAD], decision_next};
        end
      end

      always @(posedge gclk) begin
        mlsd_dec[window*PATH_W+:PATH_W] <= decision_q[OUTPUT_PAD*PATH_W+:PATH_W];
      end
    end
  endgenerate

endmodule
