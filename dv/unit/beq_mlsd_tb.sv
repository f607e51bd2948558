// Unit testbench of the MLSD against a per-window Viterbi written from the specification.
module beq_mlsd_tb #(
    parameter int LANES = 112
);

  // The shared constants are not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WINDOWS = LANES / BEQ_BLOCK;
  localparam int LATENCY = BEQ_LAT_MLSD - BEQ_LAT_FFE;
  localparam int MAX_WORDS = 1200;
  localparam int MIN_CHECKED = 150;
  localparam int DISTANCE_MAX = 252;  // quarter y LSBs
  localparam int SQUARE_SHIFT = 8;

  // DUT
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       test_en = 1'b0;
  logic                       enable = 1'b0;
  logic [  BEQ_Y_W*LANES-1:0] y_data;
  logic [    BEQ_LEVEL_W-1:0] y_level;
  logic [      BEQ_ISI_W-1:0] y_isi;
  logic [BEQ_DEC_W*LANES-1:0] mlsd_dec;

  beq_mlsd #(
      .LANES(LANES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .test_en (test_en),
      .enable  (enable),
      .y_data  (y_data),
      .y_level (y_level),
      .y_isi   (y_isi),
      .mlsd_dec(mlsd_dec)
  );

  always #1054 clk = ~clk;

  // STIMULUS RECORD
  // Word m is driven on the ports after edge m, and the gated clock runs at
  // edge e when enable was high before it.
  int word_y[MAX_WORDS][LANES];
  int word_level[MAX_WORDS];
  int word_isi[MAX_WORDS];
  bit clocked[MAX_WORDS + LATENCY + 2];
  int edge_count = 0;
  int errors = 0;
  int checked = 0;
  int gated_checks = 0;

  // REFERENCE
  function automatic int symbol_y(int k);
    int word = k / LANES;
    return word_y[word][k-word*LANES];
  endfunction

  // L, P and the target are in quarters of a y LSB, and so is the distance
  // 4y - (L*a + P*b).
  int fractions = 0;

  function automatic int target(int level, int isi, int next, int previous);
    int exact = level * (2 * next - 3) + isi * (2 * previous - 3);
    if (exact % 4 != 0) fractions++;
    return exact;
  endfunction

  function automatic int branch_metric(int y, int level, int isi, int next, int previous);
    int error = 4 * y - target(level, isi, next, previous);
    int clipped = (error < 0) ? -error : error;
    if (clipped > DISTANCE_MAX) clipped = DISTANCE_MAX;
    return (clipped * clipped) >> SQUARE_SHIFT;
  endfunction

  // Decisions of block b of word w as level indices, symbol 0 of the block first.
  task automatic viterbi_block(input int w, input int b, output int decision[BEQ_BLOCK]);
    int metric[BEQ_STATES];
    int next_metric[BEQ_STATES];
    int survivor[BEQ_WINDOW][BEQ_STATES];
    int first = LANES * w + BEQ_BLOCK * b - BEQ_WARMUP;
    int state;
    for (int s = 0; s < BEQ_STATES; s++) metric[s] = 0;
    for (int step = 0; step < BEQ_WINDOW; step++) begin
      int y = symbol_y(first + step);
      for (int next = 0; next < BEQ_STATES; next++) begin
        next_metric[next] = -1;
        for (int previous = 0; previous < BEQ_STATES; previous++) begin
          int total = metric[previous] + branch_metric(
              y, word_level[w], word_isi[w], next, previous
          );
          if (next_metric[next] < 0 || total < next_metric[next]) begin
            next_metric[next] = total;
            survivor[step][next] = previous;
          end
        end
      end
      metric = next_metric;
    end
    state = 0;
    for (int s = 1; s < BEQ_STATES; s++) if (metric[s] < metric[state]) state = s;
    for (int step = BEQ_WINDOW - 1; step >= BEQ_WARMUP; step--) begin
      if (step < BEQ_WARMUP + BEQ_BLOCK) decision[step-BEQ_WARMUP] = state;
      state = survivor[step][state];
    end
  endtask

  task automatic check_word(input int w);
    int decision[BEQ_BLOCK];
    int mismatches = 0;
    for (int b = 0; b < WINDOWS; b++) begin
      viterbi_block(w, b, decision);
      for (int i = 0; i < BEQ_BLOCK; i++) begin
        int lane = BEQ_BLOCK * b + i;
        if (mlsd_dec[lane*BEQ_DEC_W+:BEQ_DEC_W] !== decision[i][BEQ_DEC_W-1:0]) begin
          mismatches++;
          if (errors < 10) begin
            $display("word %0d lane %0d: got %0d, expected %0d", w, lane,
                     mlsd_dec[lane*BEQ_DEC_W+:BEQ_DEC_W], decision[i]);
          end
        end
      end
    end
    if (mismatches > 0) errors++;
    checked++;
  endtask

  // CHECKER
  logic [BEQ_DEC_W*LANES-1:0] held;
  always @(posedge clk) begin
    int word;
    bit whole;
    clocked[edge_count] = enable;
    held <= mlsd_dec;
    #1;
    word  = edge_count - LATENCY;
    whole = word >= 1;
    if (whole) begin
      for (int e = word; e <= edge_count; e++) whole &= clocked[e];
    end
    if (whole) check_word(word);
    if (!clocked[edge_count] && edge_count > 0) begin
      gated_checks++;
      if (mlsd_dec !== held) begin
        errors++;
        $display("edge %0d: decisions changed with the clock gated", edge_count);
      end
    end
    edge_count++;
  end

  // WORD SOURCE
  int mode;  // 0 full range, 1 near the levels, 2 quiet line
  int hold_words = 0;
  int level = 128;
  int isi = 0;
  int previous_amplitude = -3;
  int noise = 8;

  function automatic int saturate(int value);
    if (value > 255) return 255;
    if (value < -256) return -256;
    return value;
  endfunction

  task automatic new_target();
    int h1 = $signed($urandom_range(255, 0) - 128);
    case ($urandom_range(
        5, 0
    ))
      0: level = $urandom_range(1023, 0);
      1: level = ($urandom_range(1, 0) != 0) ? 1023 : 0;
      default: level = $urandom_range(400, 120);
    endcase
    isi = (level * h1 + 64) >>> 7;
    hold_words = $urandom_range(4, 1);
  endtask

  task automatic drive_word(input int m);
    if (hold_words == 0) new_target();
    hold_words--;
    word_level[m] = level;
    word_isi[m]   = isi;
    for (int l = 0; l < LANES; l++) begin
      int amplitude = 2 * $urandom_range(3, 0) - 3;
      int y;
      if (mode == 0) begin
        y = $urandom_range(511, 0) - 256;
      end else if (mode == 2) begin
        y = 0;
      end else begin
        int spread = $urandom_range(2 * noise, 0) + $urandom_range(2 * noise, 0) - 2 * noise;
        y = saturate(((level * amplitude + isi * previous_amplitude) >>> 2) + spread);
      end
      previous_amplitude = amplitude;
      word_y[m][l] = y;
      y_data[l*BEQ_Y_W+:BEQ_Y_W] <= y[BEQ_Y_W-1:0];
    end
    y_level <= level[BEQ_LEVEL_W-1:0];
    y_isi   <= isi[BEQ_ISI_W-1:0];
  endtask

  task automatic run_words(input int count, input int new_mode, input bit gate_on);
    repeat (count) begin
      @(posedge clk);
      if (edge_count >= MAX_WORDS - 1) break;
      mode = new_mode;
      if ($urandom_range(9, 0) == 0) noise = $urandom_range(24, 0);
      drive_word(edge_count);
      enable <= gate_on;
    end
  endtask

  initial begin
    y_data  = '0;
    y_level = '0;
    y_isi   = '0;
    #5000 rst_n = 1'b1;

    run_words(4, 1, 1'b0);
    run_words(120, 0, 1'b1);

    // An all-zero line gives mirrored survivors whose final metrics tie.
    run_words(20, 2, 1'b1);
    run_words(120, 1, 1'b1);

    // Idle with the enable toggling, then traffic again after a refill.
    run_words(12, 0, 1'b0);
    run_words(3, 0, 1'b1);
    run_words(9, 1, 1'b0);
    run_words(1, 1, 1'b1);
    run_words(5, 1, 1'b0);
    run_words(150, 1, 1'b1);
    run_words(100, 0, 1'b1);
    run_words(LATENCY + 2, 1, 1'b1);

    $display("%0d words checked, %0d with a mismatch, %0d gated edges checked, %0d fractional targets",
             checked, errors, gated_checks, fractions);
    if (errors == 0 && checked >= MIN_CHECKED && gated_checks > 0 && fractions > 0) begin
      $display("PASSED");
    end else begin
      $error("FAILED");
    end
    $finish;
  end

endmodule
