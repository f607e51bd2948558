`timescale 1ps / 1fs

module beq_case_reader #(
  parameter int LANES = 112,
  parameter int FFE_POST = 5
);

  localparam int TAPS = FFE_POST + 3;
  localparam int SET_FIELDS = TAPS + 2;  // taps, L, h1

  string name = "";
  bit    loaded = 0;
  int    lanes = 0;
  int    post = -1;
  int    code = 0;
  bit    have_code = 0;
  int    viterbi_errors = -1;                 // whole-record Viterbi, gain cases only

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

  function automatic int valid_words();
    int count = 0;
    foreach (valid[i]) if (valid[i]) count++;
    return count;
  endfunction

  // TOKENS
  function automatic void split(input string line, output string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic bit is_hex(string token, int bits);
    if (token.len() != (bits + 3) / 4) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte c = token[i];
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) return 0;
    end
    return 1;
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
            if (problem == "") begin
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
    if (problem != "") begin
      problem = $sformatf("%s: %s", path, problem);
      return;
    end
    loaded = 1;
  endtask

endmodule
