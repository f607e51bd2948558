module beq_ffe_tb;

  parameter int LANES = 112;
  parameter int FFE_POST = 5;
  parameter int WORDS = 3000;

  localparam int NTAPS = FFE_POST + 3;
  localparam int PRE = 2;
  localparam int LATENCY = 5;  // word sampled at edge n, y at edge n + 5
  localparam int RING = 16;

  // FORMATS
  localparam int X_W = 7;  // ADC sample
  localparam int TAP_W = 10;  // tap, 256 = 1.0
  localparam int MAIN_RESET = 256;
  localparam int LEVEL_W = 10;  // L in quarter y LSBs
  localparam int LEVEL_RESET = 128;
  localparam int H1_W = 8;  // h1, 128 = 1.0
  localparam int ISI_W = 11;  // P in quarter y LSBs
  localparam int Y_W = 9;

  // SET KINDS
  localparam int SET_HOLD = 0;  // the previous word's set
  localparam int SET_SMALL = 1;  // main tap near 1.0, small others
  localparam int SET_RANDOM = 2;  // every tap over the full range
  localparam int SET_EXTREME = 3;  // every tap at one end of the range

  logic               clk = 1'b0;
  logic               rst_n;
  logic [  X_W*LANES-1:0] adc_data;
  logic                   adc_valid;
  logic [TAP_W*NTAPS-1:0] coef_taps;
  logic [    LEVEL_W-1:0] coef_level;
  logic [       H1_W-1:0] coef_h1;
  wire  [  Y_W*LANES-1:0] y_data;
  wire                    y_valid;
  wire  [    LEVEL_W-1:0] y_level;
  wire  [      ISI_W-1:0] y_isi;

  always #1 clk = ~clk;

  beq_ffe #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_data  (adc_data),
      .adc_valid (adc_valid),
      .coef_taps (coef_taps),
      .coef_level(coef_level),
      .coef_h1   (coef_h1),
      .y_data    (y_data),
      .y_valid   (y_valid),
      .y_level   (y_level),
      .y_isi     (y_isi)
  );

  int errors = 0;
  int checked = 0;
  int checked_invalid = 0;
  int saturated_high = 0;
  int saturated_low = 0;
  int in_range = 0;
  longint cycle = 0;
  longint broken_from = 0;
  longint broken_to = LATENCY;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // DIRECT CONVOLUTION
  // Words are kept as the FFE sees them: an invalid word, or one sampled in
  // reset, holds zero samples. A word sampled in reset also carries the reset set.
  typedef struct {
    bit valid;
    int x[LANES];
    int taps[NTAPS];
    int level;
    int h1;
  } word_t;

  typedef struct {
    bit valid;
    int y[LANES];
    int level;
    int isi;
  } result_t;

  word_t   older;
  word_t   middle;
  word_t   newest;
  result_t expect_ring[RING];

  function automatic int sample_at(input int symbol);
    if (symbol < 0) return older.x[symbol+LANES];
    if (symbol >= LANES) return newest.x[symbol-LANES];
    return middle.x[symbol];
  endfunction

  // The middle word is finished once the newest word is known.
  task automatic convolve_middle(input longint sample_edge);
    result_t result;
    int sum;
    int shifted;
    result.valid = middle.valid;
    result.level = middle.level;
    result.isi   = (middle.level * middle.h1 + 64) >>> 7;
    for (int lane = 0; lane < LANES; lane++) begin
      sum = 0;
      for (int j = -PRE; j <= FFE_POST; j++) sum += middle.taps[j+PRE] * sample_at(lane - j);
      shifted = (sum + 64) >>> 7;
      if (shifted > 255) begin
        result.y[lane] = 255;
        saturated_high++;
      end else if (shifted < -256) begin
        result.y[lane] = -256;
        saturated_low++;
      end else begin
        result.y[lane] = shifted;
        in_range++;
      end
    end
    expect_ring[(sample_edge+LATENCY)%RING] = result;
  endtask

  function automatic word_t reset_word();
    word_t word;
    word.valid = 1'b0;
    for (int lane = 0; lane < LANES; lane++) word.x[lane] = 0;
    for (int tap = 0; tap < NTAPS; tap++) word.taps[tap] = (tap == PRE) ? MAIN_RESET : 0;
    word.level = LEVEL_RESET;
    word.h1 = 0;
    return word;
  endfunction

  task automatic push_word(input word_t word, input longint sample_edge);
    older  = middle;
    middle = newest;
    newest = word;
    convolve_middle(sample_edge - 1);
  endtask

  // WORD SOURCE
  word_t driven;

  task automatic new_set(input int kind);
    int end_value;
    case (kind)
      SET_HOLD: ;
      SET_SMALL: begin
        for (int tap = 0; tap < NTAPS; tap++)
        driven.taps[tap] = (tap == PRE) ? 160 + int'($urandom_range(240, 0)) :
            int'($urandom_range(160, 0)) - 80;
      end
      SET_RANDOM: begin
        for (int tap = 0; tap < NTAPS; tap++) driven.taps[tap] = int'($urandom_range(1023, 0)) - 512;
      end
      default: begin
        end_value = $urandom_range(1, 0) ? 511 : -512;
        for (int tap = 0; tap < NTAPS; tap++) driven.taps[tap] = end_value;
      end
    endcase
    if (kind == SET_EXTREME) begin
      driven.level = $urandom_range(1, 0) ? 1023 : 0;
      driven.h1 = $urandom_range(1, 0) ? 127 : -128;
    end else if (kind != SET_HOLD) begin
      driven.level = $urandom_range(1023, 0);
      driven.h1 = int'($urandom_range(255, 0)) - 128;
    end
  endtask

  task automatic drive_word(input bit valid);
    int extreme;
    extreme = ($urandom_range(7, 0) == 0);
    new_set($urandom_range(3, 0));
    driven.valid = valid;
    for (int lane = 0; lane < LANES; lane++) begin
      int x;
      if (extreme) x = $urandom_range(1, 0) ? 63 : -64;
      else x = int'($urandom_range(127, 0)) - 64;
      adc_data[X_W*lane+:X_W] = x[X_W-1:0];
      driven.x[lane] = valid ? x : 0;
    end
    for (int tap = 0; tap < NTAPS; tap++) coef_taps[TAP_W*tap+:TAP_W] = driven.taps[tap][TAP_W-1:0];
    coef_level = driven.level[LEVEL_W-1:0];
    coef_h1 = driven.h1[H1_W-1:0];
    adc_valid = valid;
  endtask

  // OUTPUT CHECK
  // Words in flight when a reset arrives come out with their valid low and
  // their samples unchecked.
  task automatic check_port();
    result_t result;
    bit broken;
    result = expect_ring[cycle%RING];
    broken = (cycle > broken_from) && (cycle <= broken_to);
    if (broken) begin
      if (y_valid !== 1'b0) fail("valid high for a word cut by reset");
      if (y_level !== LEVEL_W'(LEVEL_RESET) || y_isi !== ISI_W'(0))
        fail("set not at reset value after reset");
      return;
    end
    if (y_valid !== result.valid) fail($sformatf("valid %b, expected %b", y_valid, result.valid));
    if (y_level !== result.level[LEVEL_W-1:0])
      fail($sformatf("level %0d, expected %0d", y_level, result.level));
    if (y_isi !== result.isi[ISI_W-1:0])
      fail($sformatf("isi %0d, expected %0d", $signed(y_isi), result.isi));
    for (int lane = 0; lane < LANES; lane++) begin
      if (y_data[Y_W*lane+:Y_W] !== result.y[lane][Y_W-1:0])
        fail($sformatf(
             "lane %0d y %0d, expected %0d", lane, $signed(y_data[Y_W*lane+:Y_W]), result.y[lane]));
    end
    checked++;
    if (!result.valid) checked_invalid++;
  endtask

  // RESET
  // Asserted after edge r, so the words of edges r + 1 on are sampled in reset.
  task automatic hold_reset(input int cycles);
    rst_n = 1'b0;
    broken_from = cycle;
    broken_to = cycle + LATENCY;
    repeat (cycles) begin
      drive_word($urandom_range(1, 0));
      @(posedge clk);
      cycle++;
      push_word(reset_word(), cycle);
      @(negedge clk);
      check_port();
    end
    rst_n = 1'b1;
  endtask

  bit valid;
  int gap;

  initial begin
    rst_n  = 1'b0;
    driven = reset_word();
    older  = reset_word();
    middle = reset_word();
    newest = reset_word();
    for (int slot = 0; slot < RING; slot++) expect_ring[slot] = '{default: 0};
    @(negedge clk);
    hold_reset(6);
    gap = 0;
    for (int word = 0; word < WORDS; word++) begin
      if (word == WORDS / 2) begin
        hold_reset(1 + $urandom_range(6, 0));
      end
      if (gap > 0) begin
        gap--;
        valid = 1'b0;
      end else if ($urandom_range(15, 0) == 0) begin
        gap   = $urandom_range(4, 0);
        valid = 1'b0;
      end else begin
        valid = 1'b1;
      end
      drive_word(valid);
      @(posedge clk);
      cycle++;
      push_word(driven, cycle);
      @(negedge clk);
      check_port();
    end
    repeat (LATENCY + 1) begin
      drive_word(1'b0);
      @(posedge clk);
      cycle++;
      push_word(driven, cycle);
      @(negedge clk);
      check_port();
    end

    $display("checked %0d words, %0d invalid; lanes saturated high %0d, low %0d, in range %0d",
             checked, checked_invalid, saturated_high, saturated_low, in_range);
    if (checked < WORDS / 2 || checked_invalid == 0) fail("too few words checked");
    if (saturated_high == 0 || saturated_low == 0 || in_range == 0)
      fail("saturation not exercised");
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d errors", errors);
    $finish;
  end

endmodule
