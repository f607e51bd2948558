module e01_written (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire        mode_in_use,
    input wire        switch_busy,
    input wire        drop_word
);

  // START IN RESET
  // The address flops have no reset. A setup phase in the first cycle loads
  // them from the same address in both copies, as one block would start.
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n && psel && !penable);

  // GOLD AND CHANGED REGISTERS
  wire [63:0] gold_taps, taps;
  wire [31:0] gold_prdata, prdata;
  wire [7:0] gold_level, level;
  wire [7:0] gold_h1, h1;
  wire gold_pready, pready;
  wire gold_pslverr, pslverr;
  wire gold_thr_enable, thr_enable;
  wire gold_mode, mode;

  beq_regs_gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (gold_prdata),
      .pready      (gold_pready),
      .pslverr     (gold_pslverr),
      .coef_taps   (gold_taps),
      .coef_level  (gold_level),
      .coef_h1     (gold_h1),
      .thr_enable  (gold_thr_enable),
      .mode_request(gold_mode),
      .mode_in_use (mode_in_use),
      .switch_busy (switch_busy),
      .drop_word   (drop_word)
  );

  beq_regs u_changed (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .coef_taps   (taps),
      .coef_level  (level),
      .coef_h1     (h1),
      .thr_enable  (thr_enable),
      .mode_request(mode),
      .mode_in_use (mode_in_use),
      .switch_busy (switch_busy),
      .drop_word   (drop_word)
  );

  // EQUAL OUTPUTS
  always @* begin
    assert (prdata == gold_prdata);
    assert (pready == gold_pready);
    assert (pslverr == gold_pslverr);
    assert (taps == gold_taps);
    assert (level == gold_level);
    assert (h1 == gold_h1);
    assert (thr_enable == gold_thr_enable);
    assert (mode == gold_mode);
  end

endmodule
