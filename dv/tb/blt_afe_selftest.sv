// Front-end model driven with random words, coefficients and codes for the bit-exact cross-check.
module blt_afe_selftest;

  reg          clk;
  reg          rst_n;
  reg  [223:0] tx_sym;
  reg  [27:0]  coef;
  reg  [6:0]   dac_code;
  wire [223:0] dec;
  wire [111:0] err;

  int              words;
  int              input_fd;
  string           path;
  longint unsigned state;
  int              setting;

  blt_afe_model afe (
    .clk     (clk),
    .rst_n   (rst_n),
    .tx_sym  (tx_sym),
    .coef    (coef),
    .dac_code(dac_code),
    .dec     (dec),
    .err     (err)
  );

  function automatic longint unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // COEFFICIENT SETTINGS, c(-2) c(-1) c(0) c(+1)
  function automatic bit [27:0] setting_coef(input int index);
    case (index % 6)
      0:       return {7'sd0, 7'sd40, 7'sd0, 7'sd0};
      1:       return {7'sd0, 7'sd38, -7'sd6, 7'sd0};
      2:       return {-7'sd2, 7'sd34, -7'sd10, 7'sd0};
      3:       return {-7'sd4, 7'sd30, -7'sd12, 7'sd2};
      4:       return {7'sd8, 7'sd16, -7'sd20, -7'sd8};
      default: return {-7'sd20, 7'sd48, 7'sd8, -7'sd8};
    endcase
  endfunction

  always #1 clk = ~clk;

  initial begin
    clk      = 0;
    rst_n    = 0;
    tx_sym   = '0;
    coef     = '0;
    dac_code = '0;
    state    = 64'h2545_F491_4F6C_DD1D;
    setting  = 0;
    words    = 300;
    void'($value$plusargs("WORDS=%d", words));
    input_fd = 0;
    if ($value$plusargs("INPUTS=%s", path)) begin
      input_fd = $fopen(path, "w");
      if (input_fd == 0) $fatal(1, "blt_afe_selftest: cannot write %s", path);
    end

    // deep noise tails, out of reach of a short record
    if ($value$plusargs("GAUSSIAN=%s", path)) begin
      int fd;
      longint unsigned z;
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "blt_afe_selftest: cannot write %s", path);
      for (int i = 0; i < 4096; i++) begin
        z = next_random();
        z = {z[63], z[62:0] >> (i % 64)};
        $fwrite(fd, "%016h %0d\n", z, afe.gaussian(z));
      end
      $fclose(fd);
    end

    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int k = 0; k < words; k++) begin
      for (int part = 0; part < 4; part++) tx_sym[64*part+:64] = next_random();
      if (k % 37 == 0) begin
        coef = setting_coef(setting);
        setting++;
      end
      dac_code = 7'(next_random());
      if (input_fd != 0) $fwrite(input_fd, "%0d %056h %07h %0d\n", k, tx_sym, coef, $signed(dac_code));
      if (^{dec, err} === 1'bx) $fatal(1, "blt_afe_selftest: unknown model output");
      @(negedge clk);
    end
    if (input_fd != 0) $fclose(input_fd);
    $display("blt_afe_selftest: %0d words", words);
    $finish;
  end

endmodule
