// Behavioural channel and analog front end seen by the receive side.
module blt_afe_model (
  input  wire         clk,
  input  wire         rst_n,
  input  wire [223:0] tx_sym,
  input  wire [27:0]  coef,
  input  wire [6:0]   dac_code,
  output reg  [223:0] dec,
  output reg  [111:0] err
);

  localparam int LANES = 112;
  localparam int TAPS = 4;
  localparam int WORDS_KEPT = 4;                // words k-3 to k
  localparam int SPAN = WORDS_KEPT * LANES;
  localparam int OUT_FIRST = 2 * LANES;         // word k-1, the one registered at edge k
  localparam int DAC_STEP = 1024;
  localparam int PULSE_MAX = 96;
  localparam int XTALK_MAX = 96;
  localparam int PRBS_PERIOD = 32767;
  localparam longint unsigned GAMMA = 64'h9E37_79B9_7F4A_7C15;
  localparam longint unsigned MIX1 = 64'hBF58_476D_1CE4_E5B9;
  localparam longint unsigned MIX2 = 64'h94D0_49BB_1331_11EB;

  // CHANNEL
  string           channel_name;
  int              pulse_pre;
  int              pulse_len;
  int              pulse        [PULSE_MAX];
  int              xtalk_len;
  int              xtalk        [XTALK_MAX];
  int              xtalk_offset;
  int              noise_mul;
  longint unsigned noise_seed;
  bit              prbs         [PRBS_PERIOD];

  // HISTORY
  int              amp          [SPAN];         // partner symbol amplitudes
  int              aggr         [SPAN];         // aggressor amplitudes
  int              ffe_out      [SPAN];
  int              coef_word    [WORDS_KEPT][TAPS];
  longint          word_index;                  // word sampled at this edge
  int              sample       [LANES];

  // TEST IMPAIRMENT
  bit              block_on;
  int              block_coef   [TAPS];         // partner setting that garbles the decisions

  // RECORD
  int              record_fd;
  longint          record_from;
  longint          record_rows;

  function automatic int gray_to_amp(input bit [1:0] gray);
    case (gray)
      2'b00:   return -3;
      2'b01:   return -1;
      2'b11:   return 1;
      default: return 3;
    endcase
  endfunction

  function automatic int pulse_tap(input int t);
    int i;
    i = t + pulse_pre;
    if (i >= 0 && i < pulse_len) return pulse[i];
    return 0;
  endfunction

  // NOISE
  `include "blt_noise_table.svh"

  localparam int NOISE_FIELD_BITS = NOISE_FRACTION_BITS + $clog2(NOISE_STEPS);

  // Index a copy of the knots, because indexing the parameter array is slow in the simulator.
  int noise_knots [NOISE_OCTAVES*(NOISE_STEPS+1)] = NOISE_KNOTS;

  // Inverse CDF of the normal distribution with the 63 low bits as the two-sided tail probability.
  // Each octave of that probability has its own row of knots, so the table stays fine out to 7 sigma.
  function automatic longint gaussian(input longint unsigned z);
    longint unsigned tail;
    longint unsigned field;
    int              octave;
    int              base;
    longint          fraction;
    longint          value;
    tail   = {1'b0, z[62:0]};
    octave = 0;
    while (octave < NOISE_OCTAVES && tail[62-octave] == 1'b0) octave++;
    if (octave == NOISE_OCTAVES) begin
      value = noise_knots[(NOISE_OCTAVES-1)*(NOISE_STEPS+1)];
    end else begin
      field    = (tail >> (62 - NOISE_FIELD_BITS - octave)) & ((64'd1 << NOISE_FIELD_BITS) - 1);
      base     = octave * (NOISE_STEPS + 1) + int'(field >> NOISE_FRACTION_BITS);
      fraction = longint'(field & ((64'd1 << NOISE_FRACTION_BITS) - 1));
      value    = (longint'(noise_knots[base]) * ((64'sd1 << NOISE_FRACTION_BITS) - fraction)
                + longint'(noise_knots[base+1]) * fraction) >>> NOISE_FRACTION_BITS;
    end
    return z[63] ? -value : value;
  endfunction

  function automatic int noise_at(input longint index);
    longint unsigned z;
    z = noise_seed + longint'(index + 1) * GAMMA;
    z = (z ^ (z >> 30)) * MIX1;
    z = (z ^ (z >> 27)) * MIX2;
    z = z ^ (z >> 31);
    return int'((gaussian(z) * noise_mul + (64'sd1 << (NOISE_SCALE_BITS - 1))) >>> NOISE_SCALE_BITS);
  endfunction

  function automatic int aggressor_at(input longint index);
    int position;
    position = int'((2 * index + longint'(xtalk_offset)) % longint'(PRBS_PERIOD));
    return gray_to_amp({prbs[position], prbs[(position+1)%PRBS_PERIOD]});
  endfunction

  // CHANNEL LOAD
  task automatic use_benign();
    channel_name = "benign";
    pulse_pre    = 1;
    pulse_len    = 4;
    pulse[0]     = 6;
    pulse[1]     = 410;
    pulse[2]     = 20;
    pulse[3]     = 4;
    xtalk_len    = 0;
    xtalk_offset = 0;
    noise_mul    = 0;
  endtask

  task automatic load_channel(input string path);
    int    fd;
    string line;
    string key;
    int    value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "blt_afe_model: cannot open channel file %s", path);
    pulse_len = 0;
    xtalk_len = 0;
    pulse_pre = -1;
    xtalk_offset = 0;
    noise_mul = 0;
    channel_name = path;
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if (line.substr(0, 4) == "name ") begin
        void'($sscanf(line, "%s %s", key, channel_name));
        continue;
      end
      if ($sscanf(line, "%s %d", key, value) != 2) continue;
      case (key)
        "pulse_pre":    pulse_pre = value;
        "xtalk_offset": xtalk_offset = value;
        "noise_mul":    noise_mul = value;
        "pulse": begin
          if (pulse_len == PULSE_MAX) $fatal(1, "blt_afe_model: over %0d pulse taps", PULSE_MAX);
          pulse[pulse_len] = value;
          pulse_len++;
        end
        "xtalk": begin
          if (xtalk_len == XTALK_MAX) $fatal(1, "blt_afe_model: over %0d crosstalk taps", XTALK_MAX);
          xtalk[xtalk_len] = value;
          xtalk_len++;
        end
        default: $fatal(1, "blt_afe_model: unknown key %s in %s", key, path);
      endcase
    end
    $fclose(fd);
    if (pulse_len == 0 || pulse_pre < 0 || pulse_pre > 100 || pulse_len - pulse_pre > 2 * LANES)
      $fatal(1, "blt_afe_model: bad pulse response in %s", path);
  endtask

  initial begin
    string           path;
    longint unsigned seed;
    bit [14:0]       lfsr;

    if ($value$plusargs("CHANNEL=%s", path)) load_channel(path);
    else use_benign();
    seed = 1;
    void'($value$plusargs("NOISE_SEED=%d", seed));
    noise_seed = seed;

    lfsr = '1;
    for (int n = 0; n < PRBS_PERIOD; n++) begin
      prbs[n] = lfsr[14];
      lfsr    = {lfsr[13:0], lfsr[14] ^ lfsr[13]};
    end

    // A partner setting given by +BLOCK_COEF=cm2,cm1,c0,cp1 inverts every
    // decision MSB, so the PAM2 marker and trailer never match.
    block_on = 0;
    if ($value$plusargs("BLOCK_COEF=%s", path)) begin
      if ($sscanf(path, "%d,%d,%d,%d", block_coef[0], block_coef[1], block_coef[2], block_coef[3]) != 4)
        $fatal(1, "blt_afe_model: bad +BLOCK_COEF=%s", path);
      block_on = 1;
      $display("blt_afe_model: decisions garbled at partner setting %0d %0d %0d %0d",
               block_coef[0], block_coef[1], block_coef[2], block_coef[3]);
    end

    record_fd   = 0;
    record_from = 0;
    record_rows = 0;
    if ($value$plusargs("AFE_RECORD=%s", path)) begin
      record_fd = $fopen(path, "w");
      if (record_fd == 0) $fatal(1, "blt_afe_model: cannot write %s", path);
      void'($value$plusargs("AFE_RECORD_FROM=%d", record_from));
      void'($value$plusargs("AFE_RECORD_ROWS=%d", record_rows));
    end
    $display("blt_afe_model: channel %s, %0d pulse taps, %0d crosstalk taps, noise %0d, seed %0d",
             channel_name, pulse_len, xtalk_len, noise_mul, noise_seed);
  end

  // SYMBOL PIPELINE
  bit [223:0] dec_next;
  bit [111:0] err_next;

  task automatic clear_history();
    for (int p = 0; p < SPAN; p++) begin
      amp[p]     = 0;
      aggr[p]    = 0;
      ffe_out[p] = 0;
    end
    for (int w = 0; w < WORDS_KEPT; w++)
      for (int t = 0; t < TAPS; t++) coef_word[w][t] = 0;
    word_index = 0;
  endtask

  task automatic advance();
    int g0;
    int threshold;
    int y;

    // shift in word k
    for (int p = 0; p < SPAN - LANES; p++) begin
      amp[p]  = amp[p+LANES];
      aggr[p] = aggr[p+LANES];
    end
    for (int w = 0; w < WORDS_KEPT - 1; w++)
      for (int t = 0; t < TAPS; t++) coef_word[w][t] = coef_word[w+1][t];
    for (int t = 0; t < TAPS; t++) coef_word[WORDS_KEPT-1][t] = int'($signed(coef[7*t+:7]));
    for (int l = 0; l < LANES; l++) begin
      amp[SPAN-LANES+l]  = gray_to_amp(tx_sym[2*l+:2]);
      aggr[SPAN-LANES+l] = xtalk_len > 0 ? aggressor_at(word_index * LANES + longint'(l)) : 0;
    end

    // partner FFE, each symbol with its own word's coefficients
    for (int w = 0; w < WORDS_KEPT; w++)
      for (int p = w * LANES; p < (w + 1) * LANES; p++)
        if (p >= 1 && p < SPAN - 2)
          ffe_out[p] = coef_word[w][0] * amp[p+2] + coef_word[w][1] * amp[p+1]
                     + coef_word[w][2] * amp[p] + coef_word[w][3] * amp[p-1];

    // channel and slicers on word k-1
    g0 = pulse_tap(2) * coef_word[2][0] + pulse_tap(1) * coef_word[2][1]
       + pulse_tap(0) * coef_word[2][2] + pulse_tap(-1) * coef_word[2][3];
    threshold = int'($signed(dac_code)) * DAC_STEP;
    for (int l = 0; l < LANES; l++) begin
      int p;
      p = OUT_FIRST + l;
      y = 0;
      for (int i = 0; i < pulse_len; i++) y += pulse[i] * ffe_out[p+pulse_pre-i];
      for (int i = 0; i < xtalk_len; i++) y += xtalk[i] * aggr[p-i];
      if (noise_mul != 0) y += noise_at((word_index - 1) * LANES + longint'(l));
      sample[l] = y;
      dec_next[2*l+:2] = {1'b0, y > -2 * g0} + {1'b0, y > 0} + {1'b0, y > 2 * g0};
      err_next[l]      = y > threshold;
    end
    if (block_on && coef_word[2][0] == block_coef[0] && coef_word[2][1] == block_coef[1]
        && coef_word[2][2] == block_coef[2] && coef_word[2][3] == block_coef[3])
      dec_next = dec_next ^ {LANES{2'b10}};
    if (word_index == 0) begin
      dec_next = '0;
      err_next = '0;
    end

    if (record_fd != 0 && word_index >= 1 && word_index >= record_from
        && (record_rows == 0 || word_index < record_from + record_rows)) begin
      $fwrite(record_fd, "%0d %0d %07h %056h %028h", word_index, $signed(dac_code),
              {coef_word[2][3][6:0], coef_word[2][2][6:0], coef_word[2][1][6:0], coef_word[2][0][6:0]},
              dec_next, err_next);
      for (int l = 0; l < LANES; l++) $fwrite(record_fd, " %0d", sample[l]);
      $fwrite(record_fd, "\n");
    end
    word_index++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_history();
      dec <= '0;
      err <= '0;
    end else begin
      advance();
      dec <= dec_next;
      err <= err_next;
    end
  end

  final begin
    if (record_fd != 0) $fclose(record_fd);
  end

endmodule
