module beq_dfe_tb;

  parameter int LANES = 112;
  parameter int WORDS = 4000;

  localparam int LATENCY = 4;  // y registered at edge c, DFE port at edge c + 4
  localparam int RING = 16;
  localparam int MIN_CHECKED = WORDS / 2;
  localparam int STRIDE = 16;  // one sampled lane in 16
  localparam int SAMPLES = LANES / STRIDE;

  // FORMATS
  localparam int Y_W = 9;
  localparam int LEVEL_W = 10;  // L in quarter y LSBs
  localparam int ISI_W = 11;  // P in quarter y LSBs
  localparam int CODE_W = 7;
  localparam int LEVEL_MAX = 1023;

  // Y KINDS
  localparam int KIND_UNIFORM = 0;  // every lane uniform over the 9-bit range
  localparam int KIND_EDGE = 1;  // every lane within one of a slicer or error edge
  localparam int KIND_MIXED = 2;  // lanes of both kinds

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [  Y_W*LANES-1:0] y_data;
  logic                   y_valid;
  logic [    LEVEL_W-1:0] y_level;
  logic [      ISI_W-1:0] y_isi;
  logic [     CODE_W-1:0] dac_code;
  logic                   thr_enable;
  wire  [    2*LANES-1:0] dfe_dec;
  wire  [      LANES-1:0] dfe_err;
  wire  [      LANES-1:0] dfe_esign;
  wire                    dfe_valid;
  wire  [            3:0] dfe_phase;
  wire  [            1:0] dfe_prior;
  wire  [Y_W*SAMPLES-1:0] dfe_sample_y;
  wire  [    LEVEL_W-1:0] dfe_level;
  wire  [      ISI_W-1:0] dfe_isi;
  wire                    thr_gate;

  always #1 clk = ~clk;

  beq_dfe #(
      .LANES(LANES)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .y_data    (y_data),
      .y_valid   (y_valid),
      .y_level   (y_level),
      .y_isi     (y_isi),
      .dac_code  (dac_code),
      .thr_enable(thr_enable),
      .dfe_dec   (dfe_dec),
      .dfe_err   (dfe_err),
      .dfe_esign (dfe_esign),
      .dfe_valid (dfe_valid),
      .dfe_phase (dfe_phase),
      .dfe_prior (dfe_prior),
      .dfe_sample_y(dfe_sample_y),
      .dfe_level (dfe_level),
      .dfe_isi   (dfe_isi),
      .thr_gate  (thr_gate)
  );

  int errors = 0;
  int checked = 0;
  int checked_err_on = 0;
  int checked_after_gap = 0;
  int phases_seen[STRIDE];
  int gate_on = 0;
  int gate_off = 0;
  int level_hits[4];
  int exact_slice = 0;  // z on a data threshold
  int exact_error = 0;  // e = 0
  int exact_code = 0;  // z on the error-slicer threshold
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // SERIAL REFERENCE
  // The DFE recursion of the specification, one symbol after another, with L,
  // P and the slicer input z = 4y - P*a(k-1) in quarters of a y LSB. The
  // slicer inputs are kept so that the error bits can be formed once the
  // threshold code of their output edge is known.
  int last_level = 0;
  int valid_words = 0;

  typedef struct {
    bit valid;
    bit after_gap;
    int phase;
    int prior;
    int level_value;
    int isi_value;
    int y[LANES];
    int level[LANES];
    bit esign[LANES];
    int slicer_in[LANES];
  } word_t;

  word_t expect_ring[RING];
  bit expect_set[RING];
  int code_ring[RING];
  bit enable_ring[RING];

  function automatic int amplitude(input int index);
    return 2 * index - 3;
  endfunction

  function automatic int slice(input int z, input int level);
    return int'(z >= -2 * level) + int'(z >= 0) + int'(z >= 2 * level);
  endfunction

  function automatic int clamp_y(input int value);
    if (value > 255) return 255;
    if (value < -256) return -256;
    return value;
  endfunction

  // Nearest y, within one, that puts z at the wanted value.
  function automatic int y_for(input int z, input int isi, input int prior);
    return clamp_y(((z + isi * amplitude(prior)) >>> 2) + int'($urandom_range(2, 0)) - 1);
  endfunction

  // WORD SOURCE
  bit last_valid = 1'b0;

  task automatic drive_word(input bit valid, input int level, input int isi, input int kind);
    word_t word;
    int y;
    int z;
    int index;
    int target;
    int code_value;
    code_value = $signed(dac_code);
    word.valid = valid;
    word.after_gap = valid && !last_valid;
    word.phase = valid_words % STRIDE;
    word.prior = last_level;
    word.level_value = level;
    word.isi_value = isi;
    last_valid = valid;
    if (valid) valid_words++;
    for (int lane = 0; lane < LANES; lane++) begin
      int lane_kind;
      lane_kind = (kind == KIND_MIXED) ? $urandom_range(1, 0) : kind;
      if (lane_kind == KIND_UNIFORM) begin
        y = int'($urandom_range(511, 0)) - 256;
      end else begin
        case ($urandom_range(
            3, 0
        ))
          0: target = 2 * level * (int'($urandom_range(2, 0)) - 1);
          1: target = level * amplitude($urandom_range(3, 0));
          2: target = 8 * code_value;
          default: target = int'($urandom_range(4000, 0)) - 2000;
        endcase
        y = y_for(target, isi, last_level);
      end
      y_data[Y_W*lane+:Y_W] = y[Y_W-1:0];
      word.y[lane] = y;
      if (valid) begin
        z = 4 * y - isi * amplitude(last_level);
        index = slice(z, level);
        word.level[lane] = index;
        word.slicer_in[lane] = z;
        word.esign[lane] = (z - level * amplitude(index)) < 0;
        if (z == -2 * level || z == 0 || z == 2 * level) exact_slice++;
        if (z == level * amplitude(index)) exact_error++;
        level_hits[index]++;
        last_level = index;
      end
    end
    y_valid = valid;
    y_level = level[LEVEL_W-1:0];
    y_isi = isi[ISI_W-1:0];
    expect_ring[(cycle+LATENCY)%RING] = word;
    expect_set[(cycle+LATENCY)%RING] = 1'b1;
  endtask

  // OUTPUT CHECK
  // Bits registered at edge m use the code and enable driven after edge m - 2.
  task automatic check_port();
    word_t word;
    int slot;
    int code_value;
    bit enable;
    bit err;
    slot = cycle % RING;
    if (!expect_set[slot]) begin
      if (dfe_valid !== 1'b0) fail("valid out of reset without a word");
      return;
    end
    word = expect_ring[slot];
    expect_set[slot] = 1'b0;
    if (dfe_valid !== word.valid) begin
      fail($sformatf("valid %b, expected %b", dfe_valid, word.valid));
      return;
    end
    check_side(word);
    if (!word.valid) return;
    if (dfe_prior !== word.prior[1:0])
      fail($sformatf("prior decision %0d, expected %0d", dfe_prior, word.prior));
    code_value = code_ring[(cycle+RING-2)%RING];
    enable = enable_ring[(cycle+RING-2)%RING];
    for (int lane = 0; lane < LANES; lane++) begin
      err = enable && (word.slicer_in[lane] > 8 * code_value);
      if (enable && word.slicer_in[lane] == 8 * code_value) exact_code++;
      if (dfe_dec[2*lane+:2] !== word.level[lane][1:0])
        fail($sformatf(
             "lane %0d decision %0d, expected %0d", lane, dfe_dec[2*lane+:2], word.level[lane]));
      if (dfe_esign[lane] !== word.esign[lane])
        fail($sformatf(
             "lane %0d error sign %b, expected %b (z %0d)",
             lane,
             dfe_esign[lane],
             word.esign[lane],
             word.slicer_in[lane]
             ));
      if (dfe_err[lane] !== err)
        fail($sformatf(
             "lane %0d error bit %b, expected %b (z %0d, code %0d)",
             lane,
             dfe_err[lane],
             err,
             word.slicer_in[lane],
             code_value
             ));
    end
    checked++;
    if (enable) checked_err_on++;
    if (word.after_gap) checked_after_gap++;
  endtask

  // PHASE, SAMPLES AND TARGET
  // These follow every word, valid or not.
  task automatic check_side(input word_t word);
    if (dfe_phase !== 4'(word.phase))
      fail($sformatf("phase %0d, expected %0d", dfe_phase, word.phase));
    if (dfe_level !== LEVEL_W'(word.level_value))
      fail($sformatf("L %0d, expected %0d", dfe_level, word.level_value));
    if (dfe_isi !== ISI_W'(word.isi_value))
      fail($sformatf("P %0d, expected %0d", $signed(dfe_isi), word.isi_value));
    for (int i = 0; i < SAMPLES; i++) begin
      int lane;
      lane = STRIDE * i + word.phase;
      if (dfe_sample_y[Y_W*i+:Y_W] !== Y_W'(word.y[lane]))
        fail($sformatf("sample %0d (lane %0d) y %0d, expected %0d", i, lane,
                       $signed(dfe_sample_y[Y_W*i+:Y_W]), word.y[lane]));
    end
    if (word.valid) phases_seen[word.phase]++;
  endtask

  // THRESHOLD GATE
  // The enable pipeline of the specification: the value sampled at edge m
  // acts on the bits of edge m + 1. The group must load at every edge that
  // samples an enabled code or registers compare bits, and at the edge that
  // clears them after a fall; it must not load otherwise.
  bit enable_seen = 1'b0;
  bit enable_seen_last = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen <= 1'b0;
      enable_seen_last <= 1'b0;
    end else begin
      enable_seen <= thr_enable;
      enable_seen_last <= enable_seen;
    end
  end

  // Checked at the edge, before any register of the edge loads.
  always @(posedge clk) begin
    if (thr_gate !== (thr_enable || enable_seen || enable_seen_last))
      fail($sformatf("threshold gate %b, expected %b", thr_gate, thr_enable || enable_seen || enable_seen_last));
    if (thr_gate) gate_on++;
    else gate_off++;
  end

  // CONTROL SOURCE
  task automatic drive_control();
    if ($urandom_range(7, 0) == 0) thr_enable = ~thr_enable;
    if ($urandom_range(3, 0) == 0) dac_code = 7'($urandom_range(127, 0));
    code_ring[cycle%RING]   = $signed(dac_code);
    enable_ring[cycle%RING] = thr_enable;
  endtask

  task automatic random_set(output int level, output int isi);
    int h1;
    case ($urandom_range(
        5, 0
    ))
      0: level = 0;
      1: level = LEVEL_MAX;
      2: level = $urandom_range(160, 1);
      default: level = $urandom_range(LEVEL_MAX, 0);
    endcase
    if ($urandom_range(1, 0) == 0) begin
      h1  = int'($urandom_range(255, 0)) - 128;
      isi = (level * h1 + 64) >>> 7;
    end else begin
      isi = int'($urandom_range(2047, 0)) - 1024;
    end
  endtask

  // RESET IN MID-TRAFFIC
  // The pipeline drops its words and the previous decision returns to index 0.
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    last_level = 0;
    last_valid = 1'b0;
    valid_words = 0;
    for (int slot = 0; slot < RING; slot++) expect_set[slot] = 1'b0;
    y_valid = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      if (dfe_valid !== 1'b0) fail("valid during reset");
      drive_control();
    end
    rst_n = 1'b1;
  endtask

  int level;
  int isi;
  int kind;
  bit valid;
  int gap;

  initial begin
    rst_n = 1'b0;
    y_data = '0;
    y_valid = 1'b0;
    y_level = LEVEL_W'(128);
    y_isi = '0;
    dac_code = 7'd0;
    thr_enable = 1'b0;
    for (int slot = 0; slot < RING; slot++) expect_set[slot] = 1'b0;
    @(negedge clk);
    drive_control();
    apply_reset(3);
    gap = 0;
    for (int word = 0; word < WORDS; word++) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_port();
      if (word == WORDS / 2) begin
        apply_reset(2 + $urandom_range(3, 0));
        continue;
      end
      random_set(level, isi);
      if (gap > 0) begin
        gap--;
        valid = 1'b0;
      end else if ($urandom_range(15, 0) == 0) begin
        gap   = $urandom_range(5, 0);
        valid = 1'b0;
      end else begin
        valid = 1'b1;
      end
      kind = $urandom_range(2, 0);
      drive_word(valid, level, isi, kind);
      drive_control();
    end
    repeat (LATENCY + 1) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_port();
      drive_word(1'b0, 128, 0, KIND_UNIFORM);
      drive_control();
    end

    $display(
        "checked %0d words, %0d with the error slicer on, %0d after a gap; levels %0d %0d %0d %0d",
        checked, checked_err_on, checked_after_gap, level_hits[0], level_hits[1], level_hits[2],
        level_hits[3]);
    $display("threshold gate on in %0d cycles, off in %0d", gate_on, gate_off);
    $display("z on a data threshold %0d, e = 0 %0d, z on the code threshold %0d", exact_slice,
             exact_error, exact_code);
    if (exact_slice == 0 || exact_error == 0 || exact_code == 0) fail("edges never hit exactly");
    if (checked < MIN_CHECKED || checked_err_on == 0 || checked_after_gap == 0)
      fail("too few words checked");
    if (gate_on == 0 || gate_off == 0) fail("threshold gate never toggled");
    for (int phase = 0; phase < STRIDE; phase++)
    if (phases_seen[phase] == 0) fail($sformatf("phase %0d never seen", phase));
    for (int index = 0; index < 4; index++)
    if (level_hits[index] == 0) fail("a level never decided");
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d errors", errors);
    $finish;
  end

endmodule
