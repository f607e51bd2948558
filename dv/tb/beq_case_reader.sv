`timescale 1ps / 1fs

module beq_case_reader #(
  parameter int LANES = 112,
  parameter int FFE_POST = 5
);

  `include "beq_defs.vh"
  `include "beq_regs.vh"

  localparam int TAPS = FFE_POST + 3;
  localparam int TAP_MIN = -(1 << (BEQ_COEF_W - 1));
  localparam int TAP_MAX = (1 << (BEQ_COEF_W - 1)) - 1;
  localparam int LEVEL_MAX = (1 << BEQ_LEVEL_W) - 1;
  localparam int H1_MIN = -(1 << (BEQ_H1_W - 1));
  localparam int H1_MAX = (1 << (BEQ_H1_W - 1)) - 1;
  localparam int SET_FIELDS = TAPS + 2;  // taps, L, h1

  string name = "";
  bit    loaded = 0;
  int    lanes = 0;
  int    post = -1;
  int    code = 0;
  bit    have_code = 0;
  int    viterbi_errors = -1;                 // whole-record Viterbi, gain cases only
  bit    adapt = 0;                           // active set and irq checked at every edge
  int    mode = -1;                           // MODE before word 0, -1 where the case leaves it open
  bit    check_mlsd = 1;                      // 0: mlsd_dec not computed, DFE mode only
  real   mmse = -1.0;                         // floating-point MMSE, y LSB squared per symbol
  int    target_log2 = -1;                    // MSE window of the convergence target, 2^W words
  int    target_edge = -1;                    // edge of the MSE read the target judges

  // WORDS
  logic [7*LANES-1:0] adc[$];
  bit                 valid[$];
  logic [2*LANES-1:0] tx[$];
  logic [2*LANES-1:0] dfe_dec[$];
  logic [LANES-1:0]   dfe_err[$];
  logic [LANES-1:0]   dfe_esign[$];
  logic [2*LANES-1:0] mlsd_dec[$];

  // COEFFICIENT SETS
  int set_word[$];
  int set_field[$];  // SET_FIELDS values a set: c(-2) .. c(+FFE_POST), L, h1

  // EXPECTED ACTIVE SETS, IRQ LEVELS
  int eset_word[$];
  int eset_field[$];  // SET_FIELDS values an expected set
  int irq_edge[$];
  bit irq_value[$];

  // STIMULI AT EXACT EDGES
  int          apb_edge[$];
  bit          apb_write[$];
  logic [11:0] apb_addr[$];
  logic [31:0] apb_data[$];
  int          freeze_word[$];
  bit          freeze_value[$];

  function automatic int words();
    return adc.size();
  endfunction

  function automatic int sets();
    return set_word.size();
  endfunction

  function automatic int set_tap(int set, int tap);
    return set_field[set * SET_FIELDS + tap];
  endfunction

  function automatic int set_level(int set);
    return set_field[set * SET_FIELDS + TAPS];
  endfunction

  function automatic int set_h1(int set);
    return set_field[set * SET_FIELDS + TAPS + 1];
  endfunction

  function automatic int eset_tap(int index, int tap);
    return eset_field[index * SET_FIELDS + tap];
  endfunction

  function automatic int eset_level(int index);
    return eset_field[index * SET_FIELDS + TAPS];
  endfunction

  function automatic int eset_h1(int index);
    return eset_field[index * SET_FIELDS + TAPS + 1];
  endfunction

  // Last case edge with an expected result: the last word, access, set or
  // irq change.
  function automatic int last_edge();
    int last = adc.size() - 1;
    if (eset_word.size() > 0 && eset_word[$] > last) last = eset_word[$];
    if (apb_edge.size() > 0 && apb_edge[$] > last) last = apb_edge[$];
    if (irq_edge.size() > 0 && irq_edge[$] > last) last = irq_edge[$];
    return last;
  endfunction

  function automatic int apb_read_at(int e);
    foreach (apb_edge[i]) if (apb_edge[i] == e && !apb_write[i]) return i;
    return -1;
  endfunction

  function automatic int valid_words();
    int count = 0;
    foreach (valid[i]) if (valid[i]) count++;
    return count;
  endfunction

  // TOKENS
  function automatic bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  function automatic void split(input string line, output string tokens[$]);
    int i = 0;
    tokens.delete();
    while (i < line.len()) begin
      int first;
      while (i < line.len() && is_space(line[i])) i++;
      first = i;
      while (i < line.len() && !is_space(line[i])) i++;
      if (i > first) tokens.push_back(line.substr(first, i - 1));
    end
  endfunction

  function automatic bit is_short_hex(string token, int digits);
    if (token.len() == 0 || token.len() > digits) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte c = token[i];
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) return 0;
    end
    return 1;
  endfunction

  function automatic bit is_hex(string token, int bits);
    return token.len() == (bits + 3) / 4 && is_short_hex(token, token.len());
  endfunction

  function automatic bit is_real(string token);
    bit digit = 0;
    if (token.len() == 0) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte c = token[i];
      if (c >= "0" && c <= "9") digit = 1;
      else if (!(c == "." || c == "e" || c == "E" || c == "+" || c == "-")) return 0;
    end
    return digit;
  endfunction

  function automatic bit is_bit(string token);
    return token == "0" || token == "1";
  endfunction

  // Checks the NTAPS+2 values of a set or eset line against the formats.
  function automatic string set_range(string tokens[$], int first);
    int level;
    int h1;
    for (int i = first; i < tokens.size(); i++) if (!is_decimal(tokens[i])) return $sformatf("field '%s' is not decimal", tokens[i]);
    for (int t = 0; t < TAPS; t++) begin
      int value = decimal(tokens[first + t]);
      if (value < TAP_MIN || value > TAP_MAX) return $sformatf("tap %0d value %0d outside %0d to %0d", t, value, TAP_MIN, TAP_MAX);
    end
    level = decimal(tokens[first + TAPS]);
    h1 = decimal(tokens[first + TAPS + 1]);
    if (level < 0 || level > LEVEL_MAX) return $sformatf("L %0d outside 0 to %0d", level, LEVEL_MAX);
    if (h1 < H1_MIN || h1 > H1_MAX) return $sformatf("h1 %0d outside %0d to %0d", h1, H1_MIN, H1_MAX);
    return "";
  endfunction

  function automatic bit is_decimal(string token);
    int start = (token.len() > 1 && token[0] == "-") ? 1 : 0;
    if (token.len() == 0) return 0;
    for (int i = start; i < token.len(); i++) if (token[i] < "0" || token[i] > "9") return 0;
    return 1;
  endfunction

  function automatic int decimal(string token);
    int value;
    void'($sscanf(token, "%d", value));
    return value;
  endfunction

  // One whole line. The simulator may hand a long line over in pieces, so
  // pieces are joined until the newline.
  function automatic bit read_line(input int fd, output string line);
    string piece;
    line = "";
    forever begin
      piece = "";
      if ($fgets(piece, fd) == 0) return line.len() > 0;
      line = {line, piece};
      if (piece.len() > 0 && piece[piece.len() - 1] == "\n") return 1;
    end
  endfunction

  // LOADING
  // Returns an empty string when the file is complete and consistent with
  // the build, otherwise the reason for refusing it.
  task automatic load(input string path, output string problem);
    int                 fd;
    int                 line_number = 0;
    string              line;
    string              tokens[$];
    logic [7*LANES-1:0] adc_word;
    logic [2*LANES-1:0] tx_word;
    logic [2*LANES-1:0] dec_word;
    logic [LANES-1:0]   err_word;
    logic [LANES-1:0]   esign_word;
    logic [2*LANES-1:0] mlsd_word;

    problem = "";
    name = path;
    loaded = 0;
    lanes = 0;
    post = -1;
    have_code = 0;
    viterbi_errors = -1;
    adapt = 0;
    mode = -1;
    check_mlsd = 1;
    mmse = -1.0;
    target_log2 = -1;
    target_edge = -1;
    eset_word.delete();
    eset_field.delete();
    irq_edge.delete();
    irq_value.delete();
    apb_edge.delete();
    apb_write.delete();
    apb_addr.delete();
    apb_data.delete();
    freeze_word.delete();
    freeze_value.delete();
    adc.delete();
    valid.delete();
    tx.delete();
    dfe_dec.delete();
    dfe_err.delete();
    dfe_esign.delete();
    mlsd_dec.delete();
    set_word.delete();
    set_field.delete();

    fd = $fopen(path, "r");
    if (fd == 0) begin
      problem = $sformatf("case file %s cannot be opened", path);
      return;
    end

    while (!$feof(fd) && problem == "") begin
      if (!read_line(fd, line)) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;

      case (tokens[0])
        "lanes": begin
          if (tokens.size() != 2 || !is_decimal(tokens[1])) problem = "malformed lanes line";
          else begin
            lanes = decimal(tokens[1]);
            if (lanes != LANES) problem = $sformatf("case has %0d lanes, the build %0d", lanes, LANES);
          end
        end

        "post": begin
          if (tokens.size() != 2 || !is_decimal(tokens[1])) problem = "malformed post line";
          else begin
            post = decimal(tokens[1]);
            if (post != FFE_POST) problem = $sformatf("case has %0d post-cursor taps, the build %0d", post, FFE_POST);
          end
        end

        "code": begin
          if (tokens.size() != 2 || !is_decimal(tokens[1])) problem = "malformed code line";
          else begin
            code = decimal(tokens[1]);
            have_code = 1;
            if (code < -64 || code > 63) problem = $sformatf("code %0d outside the 7-bit range", code);
          end
        end

        "viterbi": begin
          if (tokens.size() != 2 || !is_decimal(tokens[1])) problem = "malformed viterbi line";
          else viterbi_errors = decimal(tokens[1]);
        end

        "set": begin
          if (post != FFE_POST || lanes != LANES) problem = "set line before the lanes and post lines";
          else if (tokens.size() != 2 + SET_FIELDS) problem = $sformatf("set line with %0d fields, expected %0d", tokens.size() - 1, 1 + SET_FIELDS);
          else begin
            for (int i = 1; i < tokens.size(); i++) if (!is_decimal(tokens[i])) problem = $sformatf("set field '%s' is not decimal", tokens[i]);
            if (problem == "") problem = set_range(tokens, 2);
            if (problem != "") problem = {"set ", problem};
            else begin
              int index = decimal(tokens[1]);
              if (set_word.size() == 0 && index != 0) problem = "first set line does not start at word 0";
              else if (set_word.size() > 0 && index <= set_word[$]) problem = "set lines out of order";
              set_word.push_back(index);
              for (int i = 2; i < tokens.size(); i++) set_field.push_back(decimal(tokens[i]));
            end
          end
        end

        "word": begin
          if (tokens.size() != 8) problem = $sformatf("word line with %0d fields, expected 7", tokens.size() - 1);
          else if (lanes != LANES) problem = "word line before the lanes line";
          else if (!is_hex(tokens[1], 7 * LANES)) problem = "adc field is not 7*LANES bits of hex";
          else if (tokens[2] != "0" && tokens[2] != "1") problem = "valid field is not 0 or 1";
          else if (!is_hex(tokens[3], 2 * LANES)) problem = "tx field is not 2*LANES bits of hex";
          else if (!is_hex(tokens[4], 2 * LANES)) problem = "dfe_dec field is not 2*LANES bits of hex";
          else if (!is_hex(tokens[5], LANES)) problem = "dfe_err field is not LANES bits of hex";
          else if (!is_hex(tokens[6], LANES)) problem = "dfe_esign field is not LANES bits of hex";
          else if (!is_hex(tokens[7], 2 * LANES)) problem = "mlsd_dec field is not 2*LANES bits of hex";
          else begin
            void'($sscanf(tokens[1], "%h", adc_word));
            void'($sscanf(tokens[3], "%h", tx_word));
            void'($sscanf(tokens[4], "%h", dec_word));
            void'($sscanf(tokens[5], "%h", err_word));
            void'($sscanf(tokens[6], "%h", esign_word));
            void'($sscanf(tokens[7], "%h", mlsd_word));
            adc.push_back(adc_word);
            valid.push_back(tokens[2] == "1");
            tx.push_back(tx_word);
            dfe_dec.push_back(dec_word);
            dfe_err.push_back(err_word);
            dfe_esign.push_back(esign_word);
            mlsd_dec.push_back(mlsd_word);
          end
        end

        "adapt": begin
          if (tokens.size() != 2 || !is_bit(tokens[1])) problem = "malformed adapt line";
          else adapt = tokens[1] == "1";
        end

        "mode": begin
          if (tokens.size() != 2 || !is_bit(tokens[1])) problem = "malformed mode line";
          else if (mode >= 0) problem = "second mode line";
          else mode = decimal(tokens[1]);
        end

        "check_mlsd": begin
          if (tokens.size() != 2 || !is_bit(tokens[1])) problem = "malformed check_mlsd line";
          else check_mlsd = tokens[1] == "1";
        end

        "apb": begin
          if (tokens.size() != 5 || !is_decimal(tokens[1]) || (tokens[2] != "w" && tokens[2] != "r")
              || !is_short_hex(tokens[3], 3) || !is_short_hex(tokens[4], 8))
            problem = "malformed apb line";
          else begin
            int          at = decimal(tokens[1]);
            logic [11:0] address;
            logic [31:0] data;
            void'($sscanf(tokens[3], "%h", address));
            void'($sscanf(tokens[4], "%h", data));
            if (at < 0) problem = $sformatf("apb edge %0d is negative", at);
            else if (address[1:0] != 2'b00) problem = $sformatf("apb address 0x%03h not word-aligned", address);
            else begin
              int position = apb_edge.size();
              while (position > 0 && apb_edge[position - 1] > at) position--;
              apb_edge.insert(position, at);
              apb_write.insert(position, tokens[2] == "w");
              apb_addr.insert(position, address);
              apb_data.insert(position, data);
            end
          end
        end

        "freeze": begin
          if (tokens.size() != 3 || !is_decimal(tokens[1]) || !is_bit(tokens[2])) problem = "malformed freeze line";
          else if (decimal(tokens[1]) < 0) problem = "freeze word is negative";
          else if (freeze_word.size() > 0 && decimal(tokens[1]) <= freeze_word[$]) problem = "freeze lines out of order";
          else begin
            freeze_word.push_back(decimal(tokens[1]));
            freeze_value.push_back(tokens[2] == "1");
          end
        end

        "eset": begin
          if (post != FFE_POST || lanes != LANES) problem = "eset line before the lanes and post lines";
          else if (tokens.size() != 2 + SET_FIELDS)
            problem = $sformatf("eset line with %0d fields, expected %0d", tokens.size() - 1, 1 + SET_FIELDS);
          else if (!is_decimal(tokens[1])) problem = "eset word is not decimal";
          else begin
            int index = decimal(tokens[1]);
            problem = set_range(tokens, 2);
            if (problem != "") problem = {"eset ", problem};
            else if (eset_word.size() == 0 && index != 0) problem = "first eset line does not start at word 0";
            else if (eset_word.size() > 0 && index <= eset_word[$]) problem = "eset lines out of order";
            else begin
              eset_word.push_back(index);
              for (int i = 2; i < tokens.size(); i++) eset_field.push_back(decimal(tokens[i]));
            end
          end
        end

        "irq": begin
          if (tokens.size() != 3 || !is_decimal(tokens[1]) || !is_bit(tokens[2])) problem = "malformed irq line";
          else if (irq_edge.size() == 0 && decimal(tokens[1]) != 0) problem = "first irq line is not at edge 0";
          else if (irq_edge.size() > 0 && decimal(tokens[1]) <= irq_edge[$]) problem = "irq lines out of order";
          else if (irq_edge.size() > 0 && (tokens[2] == "1") == irq_value[$]) problem = "irq line without a change";
          else begin
            irq_edge.push_back(decimal(tokens[1]));
            irq_value.push_back(tokens[2] == "1");
          end
        end

        "mmse": begin
          if (tokens.size() != 2 || !is_real(tokens[1])) problem = "malformed mmse line";
          else begin
            void'($sscanf(tokens[1], "%f", mmse));
            if (!(mmse > 0.0)) problem = $sformatf("mmse %s is not positive", tokens[1]);
          end
        end

        "target": begin
          if (tokens.size() != 3 || !is_decimal(tokens[1]) || !is_decimal(tokens[2])) problem = "malformed target line";
          else if (target_log2 >= 0) problem = "second target line";
          else begin
            target_log2 = decimal(tokens[1]);
            target_edge = decimal(tokens[2]);
            if (target_log2 > 15) problem = $sformatf("target window 2^%0d outside WIN_LOG2", target_log2);
            else if (target_log2 < 0 || target_edge < 0) problem = "negative target field";
          end
        end

        default: problem = $sformatf("unknown line '%s'", tokens[0]);
      endcase
      if (problem != "") problem = $sformatf("%s line %0d: %s", path, line_number, problem);
    end
    $fclose(fd);
    if (problem != "") return;

    // COMPLETENESS
    if (lanes == 0) problem = "no lanes line";
    else if (post < 0) problem = "no post line";
    else if (!have_code) problem = "no code line";
    else if (set_word.size() == 0) problem = "no set line";
    else if (adc.size() < 2) problem = "fewer than two words";
    else if (valid[$]) problem = "last word is valid";
    else if (set_word[$] >= adc.size()) problem = "set line past the last word";
    else if (valid_words() == 0) problem = "no valid word";
    else if (freeze_word.size() > 0 && freeze_word[$] >= adc.size()) problem = "freeze line past the last word";
    else if (!adapt && (eset_word.size() > 0 || irq_edge.size() > 0 || target_log2 >= 0 || mmse > 0.0))
      problem = "eset, irq, mmse or target lines without adapt 1";
    else if (adapt && mode < 0) problem = "adaptation case without a mode line";
    else if (adapt && eset_word.size() == 0) problem = "adaptation case without an eset line";
    else if (adapt && irq_edge.size() == 0) problem = "adaptation case without an irq line";
    else if ((target_log2 >= 0) != (mmse > 0.0)) problem = "target and mmse lines must come together";
    else if (target_log2 >= 0 && (apb_read_at(target_edge) < 0 || apb_addr[apb_read_at(target_edge)] != BEQ_REG_MSE))
      problem = $sformatf("no read of MSE at the target edge %0d", target_edge);
    else if (!check_mlsd && mode == 1) problem = "MLSD mode in a case without MLSD decisions";
    // Accesses may be listed in any order. Every APB transfer has a setup
    // cycle, so two accesses complete at least two edges apart.
    for (int i = 1; i < apb_edge.size() && problem == ""; i++)
      if (apb_edge[i] < apb_edge[i - 1] + 2)
        problem = $sformatf("apb accesses at edges %0d and %0d, closer than the 2 edges of an APB transfer",
                            apb_edge[i - 1], apb_edge[i]);
    if (problem == "" && !check_mlsd)
      foreach (apb_edge[i])
        if (apb_write[i] && apb_addr[i] == BEQ_REG_MODE && apb_data[i][0]) problem = "MODE = 1 written in a case without MLSD decisions";
    if (problem != "") begin
      problem = $sformatf("%s: %s", path, problem);
      return;
    end
    loaded = 1;
  endtask

endmodule
