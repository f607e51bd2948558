// Eye monitor: dwell timing, gated counting datapath and ratio test.
module blt_eye_monitor #(
    parameter integer BG_MONITOR = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire [223:0] afe_dec,
    input  wire [111:0] afe_err,
    input  wire         win_start,
    input  wire         win_abort,
    input  wire         bg_mode,
    input  wire [  4:0] cfg_exp_n,
    input  wire [  1:0] cfg_dwell_scale,
    input  wire [  7:0] cfg_settle,
    input  wire [ 13:0] cfg_lane_mask,
    output wire         win_busy,
    output wire         win_done,
    output wire [  6:0] dac_code,
    output wire [ 23:0] heights,
    output wire [  7:0] min_height,
    output wire [  1:0] worst_eye,
    output wire [ 23:0] closed_fig,
    output wire [ 41:0] edges,
    output wire [ 13:0] group_enable
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_frame.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUILD OPTION CHECK
  generate
    if ((BG_MONITOR != 0) && (BG_MONITOR != 1)) begin : g_illegal_bg_monitor
      // Elaboration stops on this missing module, which names the parameter.
      blt_illegal_parameter_BG_MONITOR u_illegal ();
    end
  endgenerate

  // WIDTHS
  localparam integer EXP_W = 5;
  localparam integer EXP_OFFSET_W = 4;  // n - EYE_EXP_MIN
  localparam integer COUNT_W = EYE_EXP_MAX - 1 + 3;  // longest dwell 2^22 cycles
  localparam integer TREE_LEVELS = 7;
  localparam integer TREE_W = 1 + TREE_LEVELS;
  localparam integer ACC_W = COUNT_W + TREE_LEVELS;  // 112 lanes for 2^22 cycles
  localparam integer SETTLE_W = 8;
  localparam integer SEG_W = 2;

  // The class bits pass the capture register, then three tree stages
  // (group sums of 8, then 14 to 4, then 4 to 1), then the accumulators.
  localparam [31:0] TREE_REG_LEVELS = 32'b1010100;
  localparam integer PIPE_DEPTH = 4;
  localparam integer GAP_LAST_INDEX = EYE_DWELL_GAP - 2;
  localparam [COUNT_W-1:0] GAP_LAST = GAP_LAST_INDEX[COUNT_W-1:0];

  localparam [SEG_W-1:0] SEG_IDLE = 2'd0;
  localparam [SEG_W-1:0] SEG_SETTLE = 2'd1;
  localparam [SEG_W-1:0] SEG_COUNT = 2'd2;
  localparam [SEG_W-1:0] SEG_GAP = 2'd3;

  localparam [EXP_W-1:0] EXP_LOW = EYE_EXP_MIN[EXP_W-1:0];
  localparam [EXP_W-1:0] EXP_HIGH = EYE_EXP_MAX[EXP_W-1:0];

  // The accumulators settle PIPE_DEPTH ticks after the last word and the
  // ratio flag one tick later, which must land inside the gap.
  generate
    if (PIPE_DEPTH + 2 > EYE_DWELL_GAP - 1) begin : g_gap_too_short
      blt_illegal_parameter_EYE_DWELL_GAP u_illegal ();
    end
  endgenerate

  // CONFIGURATION AT WINDOW START
  wire search_busy;
  wire start = win_start & ~search_busy & ~win_abort;

  wire [       EXP_W-1:0] exp_clamped = (cfg_exp_n < EXP_LOW) ? EXP_LOW :
      (cfg_exp_n > EXP_HIGH) ? EXP_HIGH : cfg_exp_n;
  wire [EXP_W-1:0] dwell_exp = exp_clamped - 1'b1 + {3'd0, cfg_dwell_scale};
  reg [COUNT_W-1:0] dwell_last_cfg;
  integer bit_index;
  always @(*) begin
    for (bit_index = 0; bit_index < COUNT_W; bit_index = bit_index + 1) begin
      dwell_last_cfg[bit_index] = (bit_index < dwell_exp);
    end
  end

  reg  [EXP_OFFSET_W-1:0] exp_offset_q;
  reg  [     COUNT_W-1:0] dwell_last_q;  // dwell length minus one
  reg  [    SETTLE_W-1:0] settle_q;
  reg  [  EYE_GROUPS-1:0] lane_mask_q;

  // Modulo 16, which holds the legal offsets 0 to 10.
  wire [EXP_OFFSET_W-1:0] exp_offset = exp_clamped[EXP_OFFSET_W-1:0] - EXP_LOW[EXP_OFFSET_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_offset_q <= {EXP_OFFSET_W{1'b0}};
      dwell_last_q <= {COUNT_W{1'b0}};
      settle_q     <= {SETTLE_W{1'b0}};
      lane_mask_q  <= {EYE_GROUPS{1'b0}};
    end else if (start) begin
      exp_offset_q <= exp_offset;
      dwell_last_q <= dwell_last_cfg;
      settle_q     <= cfg_settle;
      lane_mask_q  <= cfg_lane_mask;
    end
  end

  // SLOT STROBE
  // In background mode every stage, the dwell timing included, advances
  // only in the strobe cycle, one cycle in 16 counted from the window start.
  wire tick;
  generate
    if (BG_MONITOR == 1) begin : g_background
      reg [3:0] slot_q;
      reg       bg_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q <= 4'd0;
          bg_q   <= 1'b0;
        end else begin
          if (start) begin
            slot_q <= 4'd0;
            bg_q   <= bg_mode;
          end else if (bg_q & search_busy) begin
            slot_q <= slot_q + 4'd1;
          end
        end
      end
      assign tick = ~bg_q | (slot_q == 4'hF);
    end else begin : g_foreground
      // Without the background monitor the mode input is not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bg_mode = bg_mode;
      /* verilator lint_on UNUSEDSIGNAL */
      assign tick = 1'b1;
    end
  endgenerate

  // DWELL TIMING
  // The settle segment lasts settle + 1 ticks and the gap EYE_DWELL_GAP - 1,
  // so the counted words are those the front end sampled from the settle-th
  // cycle of the dwell on, one register stage ahead of the port.
  wire               more;
  reg  [  SEG_W-1:0] seg_q;
  reg  [COUNT_W-1:0] count_q;
  reg                first_q;  // next count tick is the first of the dwell

  wire               count_zero = (count_q == {COUNT_W{1'b0}});
  wire               step_done = tick & (seg_q == SEG_GAP) & count_zero;
  wire               counting = tick & (seg_q == SEG_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_q   <= SEG_IDLE;
      count_q <= {COUNT_W{1'b0}};
      first_q <= 1'b0;
    end else if (win_abort) begin
      seg_q <= SEG_IDLE;
    end else if (start) begin
      seg_q   <= SEG_SETTLE;
      count_q <= {{(COUNT_W - SETTLE_W) {1'b0}}, cfg_settle};
      first_q <= 1'b1;
    end else if (tick) begin
      case (seg_q)
        SEG_SETTLE: begin
          if (count_zero) begin
            seg_q   <= SEG_COUNT;
            count_q <= dwell_last_q;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        SEG_COUNT: begin
          first_q <= 1'b0;
          if (count_zero) begin
            seg_q   <= SEG_GAP;
            count_q <= GAP_LAST;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        SEG_GAP: begin
          if (!count_zero) begin
            count_q <= count_q - 1'b1;
          end else if (!more) begin
            seg_q <= SEG_IDLE;
          end else begin
            seg_q   <= SEG_SETTLE;
            count_q <= {{(COUNT_W - SETTLE_W) {1'b0}}, settle_q};
            first_q <= 1'b1;
          end
        end
        default: begin
          seg_q <= SEG_IDLE;
        end
      endcase
    end
  end

  // PIPELINE MARKERS
  // Stage 0 is the capture register, stage PIPE_DEPTH - 1 feeds the accumulators.
  reg [PIPE_DEPTH-1:0] valid_q;
  reg [PIPE_DEPTH-1:0] word_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= {PIPE_DEPTH{1'b0}};
      word_first_q <= {PIPE_DEPTH{1'b0}};
    end else if (win_abort) begin
      valid_q      <= {PIPE_DEPTH{1'b0}};
      word_first_q <= {PIPE_DEPTH{1'b0}};
    end else if (tick) begin
      valid_q      <= {valid_q[PIPE_DEPTH-2:0], seg_q == SEG_COUNT};
      word_first_q <= {word_first_q[PIPE_DEPTH-2:0], (seg_q == SEG_COUNT) & first_q};
    end
  end

  // CLOCK ENABLES
  // The capture flops of a group are clocked only in the ticks a dwell counts,
  // the trees and accumulators only while a counted word is in flight.
  wire tree_enable = tick & (|valid_q);
  wire tree_clk;

  assign group_enable = {EYE_GROUPS{counting}} & lane_mask_q;

  blt_clock_gate u_tree_gate (
      .clk    (clk),
      .enable (tree_enable),
      .test_en(test_en),
      .gclk   (tree_clk)
  );

  // CAPTURE AND CLASSIFY
  wire [      1:0] class_level;
  wire             hit_err;
  wire [LANES-1:0] class_bits;
  wire [LANES-1:0] hit_bits;

  blt_eye_capture u_capture (
      .clk         (clk),
      .test_en     (test_en),
      .afe_dec     (afe_dec),
      .afe_err     (afe_err),
      .group_enable(group_enable),
      .group_mask  (lane_mask_q),
      .word_valid  (valid_q[0]),
      .class_level (class_level),
      .hit_err     (hit_err),
      .class_bits  (class_bits),
      .hit_bits    (hit_bits)
  );

  // ADDER TREES
  wire [TREE_W-1:0] class_sum;
  wire [TREE_W-1:0] hit_sum;

  blt_adder_tree #(
      .INPUTS    (LANES),
      .IN_W      (1),
      .LEVELS    (TREE_LEVELS),
      .REG_LEVELS(TREE_REG_LEVELS),
      .OUT_W     (TREE_W)
  ) u_class_tree (
      .clk   (tree_clk),
      .in_bus(class_bits),
      .sum   (class_sum)
  );

  blt_adder_tree #(
      .INPUTS    (LANES),
      .IN_W      (1),
      .LEVELS    (TREE_LEVELS),
      .REG_LEVELS(TREE_REG_LEVELS),
      .OUT_W     (TREE_W)
  ) u_hit_tree (
      .clk   (tree_clk),
      .in_bus(hit_bits),
      .sum   (hit_sum)
  );

  // ACCUMULATORS
  // Words outside a dwell enter the trees as zero, so the drain adds nothing.
  reg [ACC_W-1:0] class_acc_q;
  reg [ACC_W-1:0] hit_acc_q;

  always @(posedge tree_clk) begin
    if (word_first_q[PIPE_DEPTH-1]) begin
      class_acc_q <= {{(ACC_W - TREE_W) {1'b0}}, class_sum};
      hit_acc_q   <= {{(ACC_W - TREE_W) {1'b0}}, hit_sum};
    end else begin
      class_acc_q <= class_acc_q + {{(ACC_W - TREE_W) {1'b0}}, class_sum};
      hit_acc_q   <= hit_acc_q + {{(ACC_W - TREE_W) {1'b0}}, hit_sum};
    end
  end

  // RATIO TEST
  // hits * 2^n > count is the same as hits > (count >> n) for integers.
  wire [ACC_W-1:0] class_scaled = (class_acc_q >> EYE_EXP_MIN) >> exp_offset_q;
  reg              above_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= 1'b0;
    end else if (tick & (seg_q == SEG_GAP)) begin
      above_q <= (hit_acc_q > class_scaled);
    end
  end

  // SEARCH
  blt_eye_search #(
      .HIT_W(ACC_W)
  ) u_search (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .abort      (win_abort),
      .step_done  (step_done),
      .above      (above_q),
      .hit_total  (hit_acc_q),
      .code       (dac_code),
      .class_level(class_level),
      .hit_err    (hit_err),
      .more       (more),
      .busy       (search_busy),
      .done       (win_done),
      .heights    (heights),
      .min_height (min_height),
      .worst_eye  (worst_eye),
      .closed_fig (closed_fig),
      .edges      (edges)
  );

  assign win_busy = search_busy;

endmodule
