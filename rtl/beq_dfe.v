// One-tap speculative DFE with the word's decisions resolved by a parallel prefix.
module beq_dfe #(
    parameter integer LANES = 112
) (
    clk,
    rst_n,
    y_data,
    y_valid,
    y_level,
    y_isi,
    dac_code,
    thr_enable,
    dfe_dec,
    dfe_err,
    dfe_esign,
    dfe_valid,
    dfe_phase,
    dfe_prior,
    dfe_sample_y,
    dfe_level,
    dfe_isi,
    thr_gate
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEVELS = 4;  // amplitudes a decision can take
  localparam integer MAP_W = LEVELS * BEQ_DEC_W;
  localparam integer SLICES = LEVELS - 1;  // data thresholds for each previous level
  localparam integer Y_ALL_W = LANES * BEQ_Y_W;
  localparam integer PRODUCTS_W = LEVELS * BEQ_Z_W;
  localparam integer PREFIX_LEVELS = $clog2(LANES);
  localparam integer PREFIX_SPLIT = PREFIX_LEVELS / 2;
  localparam integer SAMPLES = LANES / BEQ_SAMPLE_STRIDE;
  localparam integer GROUP_W = BEQ_SAMPLE_STRIDE * BEQ_Y_W;
  localparam integer UNIT_PRODUCT = 2;  // level index of amplitude +1
  localparam [31:0] PREFIX_REGS = (32'd1 << (PREFIX_LEVELS - 1)) | (32'd1 << (PREFIX_SPLIT - 1));
  localparam integer BOUND_W = BEQ_Y_W + 1;
  localparam integer CEILING_W = BEQ_Z_W - BEQ_LEVEL_FRAC;
  localparam [BEQ_Z_W-1:0] CEILING_ADD = (1 << BEQ_LEVEL_FRAC) - 1;
  localparam signed [CEILING_W-1:0] BOUND_HIGH = 1 << (BEQ_Y_W - 1);
  localparam signed [CEILING_W-1:0] BOUND_LOW = -(1 << (BEQ_Y_W - 1));
  localparam integer THRESHOLDS_W = LEVELS * SLICES * BOUND_W;

  input wire clk;
  input wire rst_n;
  input wire [BEQ_Y_W*LANES-1:0] y_data;
  input wire y_valid;
  input wire [BEQ_LEVEL_W-1:0] y_level;
  input wire [BEQ_ISI_W-1:0] y_isi;
  input wire [BEQ_CODE_W-1:0] dac_code;
  input wire thr_enable;
  output reg [BEQ_DEC_W*LANES-1:0] dfe_dec;
  output reg [LANES-1:0] dfe_err;
  output reg [LANES-1:0] dfe_esign;
  output reg dfe_valid;
  output reg [BEQ_PHASE_W-1:0] dfe_phase;
  output reg [BEQ_DEC_W-1:0] dfe_prior;
  output reg [BEQ_Y_W*SAMPLES-1:0] dfe_sample_y;
  output reg [BEQ_LEVEL_W-1:0] dfe_level;
  output reg [BEQ_ISI_W-1:0] dfe_isi;
  output wire thr_gate;

  // BUILD OPTION CHECK
  generate
    if ((LANES < 16) || (LANES > BEQ_MAX_LANES) || (LANES % 16 != 0)) begin : g_lanes_illegal
      beq_param_error_LANES_must_be_16_to_112_in_steps_of_16 u_param_error ();
    end
  endgenerate

  // WORD CONSTANTS
  // Every product of L or P with an amplitude, and the 12 thresholds
  // P*a(k-1) + (2j-2)*L, are formed once a word from the set it carries.
  // The slicer input is 4y, so each threshold t becomes the bound ceil(t/4)
  // on y, clamped one past the y range where the compare no longer changes.
  wire signed [BEQ_Z_W-1:0] level_one = {{(BEQ_Z_W - BEQ_LEVEL_W) {1'b0}}, y_level};
  wire signed [BEQ_Z_W-1:0] level_two = level_one <<< 1;
  wire signed [BEQ_Z_W-1:0] level_three = level_one + level_two;
  wire signed [BEQ_Z_W-1:0] isi_one = {{(BEQ_Z_W - BEQ_ISI_W) {y_isi[BEQ_ISI_W-1]}}, y_isi};
  wire signed [BEQ_Z_W-1:0] isi_three = isi_one + (isi_one <<< 1);

  wire [PRODUCTS_W-1:0] level_products = {level_three, level_one, -level_one, -level_three};
  wire [PRODUCTS_W-1:0] isi_products = {isi_three, isi_one, -isi_one, -isi_three};

  wire [THRESHOLDS_W-1:0] thresholds;

  genvar previous;
  genvar slice;
  generate
    for (previous = 0; previous < LEVELS; previous = previous + 1) begin : g_threshold
      wire signed [BEQ_Z_W-1:0] isi_term = isi_products[previous*BEQ_Z_W+:BEQ_Z_W];
      wire [SLICES*BEQ_Z_W-1:0] edges = {isi_term + level_two, isi_term, isi_term - level_two};
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_bound
        // The shift drops the fraction, and the top bits are within range.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [BEQ_Z_W-1:0] raised = edges[slice*BEQ_Z_W+:BEQ_Z_W] + CEILING_ADD;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [CEILING_W-1:0] ceiling = raised[BEQ_Z_W-1:BEQ_LEVEL_FRAC];
        assign thresholds[(previous*SLICES+slice)*BOUND_W+:BOUND_W] =
            (ceiling > BOUND_HIGH) ? BOUND_HIGH[BOUND_W-1:0] :
            (ceiling < BOUND_LOW) ? BOUND_LOW[BOUND_W-1:0] : ceiling[BOUND_W-1:0];
      end
    end
  endgenerate

  // STAGE A, EDGE N+6
  reg [     Y_ALL_W-1:0] y_a;
  reg                    valid_a;
  reg [THRESHOLDS_W-1:0] thresholds_a;
  reg [  PRODUCTS_W-1:0] level_products_a;
  reg [  PRODUCTS_W-1:0] isi_products_a;

  always @(posedge clk) begin
    y_a              <= y_data;
    thresholds_a     <= thresholds;
    level_products_a <= level_products;
    isi_products_a   <= isi_products;
  end

  // SLICING
  // Lane l maps the level index of symbol k-1 to its own decision.
  wire [LANES*MAP_W-1:0] maps;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slice
      wire [BEQ_Y_W-1:0] y_lane = y_a[lane*BEQ_Y_W+:BEQ_Y_W];
      wire signed [BOUND_W-1:0] sample = {{(BOUND_W - BEQ_Y_W) {y_lane[BEQ_Y_W-1]}}, y_lane};
      for (previous = 0; previous < LEVELS; previous = previous + 1) begin : g_previous
        wire [SLICES-1:0] above;
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_compare
          wire signed [BOUND_W-1:0] threshold = thresholds_a[(previous*SLICES+slice)*BOUND_W+:BOUND_W];
          assign above[slice] = sample >= threshold;
        end
        assign maps[lane*MAP_W+previous*BEQ_DEC_W+:BEQ_DEC_W] =
            {1'b0, above[0]} + {1'b0, above[1]} + {1'b0, above[2]};
      end
    end
  endgenerate

  // PREFIX, EDGES N+7 AND N+8
  wire [LANES*MAP_W-1:0] prefix;

  beq_dfe_prefix #(
      .COUNT     (LANES),
      .LEVELS    (PREFIX_LEVELS),
      .REG_LEVELS(PREFIX_REGS),
      .MAP_W     (MAP_W)
  ) u_prefix (
      .clk   (clk),
      .maps  (maps),
      .prefix(prefix)
  );

  reg [   Y_ALL_W-1:0] y_b;
  reg                  valid_b;
  reg [PRODUCTS_W-1:0] level_products_b;
  reg [PRODUCTS_W-1:0] isi_products_b;
  reg [   Y_ALL_W-1:0] y_c;
  reg                  valid_c;
  reg [PRODUCTS_W-1:0] level_products_c;
  reg [PRODUCTS_W-1:0] isi_products_c;

  always @(posedge clk) begin
    y_b              <= y_a;
    level_products_b <= level_products_a;
    isi_products_b   <= isi_products_a;
    y_c              <= y_b;
    level_products_c <= level_products_b;
    isi_products_c   <= isi_products_b;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
    end else begin
      valid_a <= y_valid;
      valid_b <= valid_a;
      valid_c <= valid_b;
    end
  end

  // THRESHOLD CONTROL
  // The code and the error bits load while THR_EN, now or at one of the two
  // edges before, is 1. The bits then keep the enable's two-edge delay and
  // are cleared once after it falls.
  reg signed [BEQ_CODE_W-1:0] code_q;
  reg                         thr_enable_q;
  reg                         thr_enable_last_q;

  assign thr_gate = thr_enable | thr_enable_q | thr_enable_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_enable_q      <= 1'b0;
      thr_enable_last_q <= 1'b0;
    end else begin
      thr_enable_q      <= thr_enable;
      thr_enable_last_q <= thr_enable_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= {BEQ_CODE_W{1'b0}};
    end else if (thr_gate) begin
      code_q <= dac_code;
    end
  end

  wire signed [BEQ_Z_W-1:0] error_threshold = {
    {(BEQ_Z_W - BEQ_CODE_W - BEQ_THR_SHIFT) {code_q[BEQ_CODE_W-1]}}, code_q, {BEQ_THR_SHIFT{1'b0}}
  };

  // WORD LOOP
  // The last decision of the last valid word is the only state that crosses
  // words. It selects every lane's decision through the prefix maps.
  reg [BEQ_DEC_W-1:0] last_q;
  wire [BEQ_DEC_W-1:0] last_next = prefix[(LANES-1)*MAP_W+last_q*BEQ_DEC_W+:BEQ_DEC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= {BEQ_DEC_W{1'b0}};
    end else if (valid_c) begin
      last_q <= last_next;
    end
  end

  // DECISIONS AND ERRORS
  wire [BEQ_DEC_W*LANES-1:0] dec_next;
  wire [LANES-1:0] err_next;
  wire [LANES-1:0] esign_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire        [BEQ_DEC_W-1:0] decision = prefix[lane*MAP_W+last_q*BEQ_DEC_W+:BEQ_DEC_W];
      wire        [BEQ_DEC_W-1:0] prior;
      wire        [  BEQ_Y_W-1:0] y_lane = y_c[lane*BEQ_Y_W+:BEQ_Y_W];
      wire signed [  BEQ_Z_W-1:0] sample;
      wire signed [  BEQ_Z_W-1:0] isi_term = isi_products_c[prior*BEQ_Z_W+:BEQ_Z_W];
      wire signed [  BEQ_Z_W-1:0] level_term = level_products_c[decision*BEQ_Z_W+:BEQ_Z_W];
      wire signed [  BEQ_Z_W-1:0] slicer_in = sample - isi_term;

      assign sample = {
        {(BEQ_Z_W - BEQ_Y_W - BEQ_LEVEL_FRAC) {y_lane[BEQ_Y_W-1]}}, y_lane, {BEQ_LEVEL_FRAC{1'b0}}
      };

      if (lane == 0) begin : g_first
        assign prior = last_q;
      end else begin : g_next
        assign prior = dec_next[(lane-1)*BEQ_DEC_W+:BEQ_DEC_W];
      end

      assign dec_next[lane*BEQ_DEC_W+:BEQ_DEC_W] = decision;
      assign esign_next[lane] = slicer_in < level_term;
      assign err_next[lane] = thr_enable_q && (slicer_in > error_threshold);
    end
  endgenerate

  // PHASE OF THE SAMPLED LANES
  // Counts the valid words that have left the last stage, so it holds the
  // number of valid words before the word now at that stage.
  reg [BEQ_PHASE_W-1:0] phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {BEQ_PHASE_W{1'b0}};
    end else if (valid_c) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // SAMPLED LANES
  // A 16:1 select of the registered samples, outside the word loop.
  wire [BEQ_Y_W*SAMPLES-1:0] sample_y_next;

  genvar sample;
  generate
    for (sample = 0; sample < SAMPLES; sample = sample + 1) begin : g_sample
      wire [GROUP_W-1:0] group = y_c[sample*GROUP_W+:GROUP_W];
      assign sample_y_next[sample*BEQ_Y_W+:BEQ_Y_W] = group[phase_q*BEQ_Y_W+:BEQ_Y_W];
    end
  endgenerate

  // OUTPUTS, EDGE N+9
  // The word's L and P are the unit multiples in the product tables.
  always @(posedge clk) begin
    dfe_dec      <= dec_next;
    dfe_esign    <= esign_next;
    dfe_prior    <= last_q;
    dfe_sample_y <= sample_y_next;
    dfe_level    <= level_products_c[UNIT_PRODUCT*BEQ_Z_W+:BEQ_LEVEL_W];
    dfe_isi      <= isi_products_c[UNIT_PRODUCT*BEQ_Z_W+:BEQ_ISI_W];
  end

  always @(posedge clk) begin
    if (thr_gate) begin
      dfe_err <= err_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid <= 1'b0;
      dfe_phase <= {BEQ_PHASE_W{1'b0}};
    end else begin
      dfe_valid <= valid_c;
      dfe_phase <= phase_q;
    end
  end

endmodule
