  `include "blt_frame.vh"
  `include "blt_fields.vh"
  `include "blt_regs.vh"
  `include "blt_states.vh"

  localparam realtime RX_PERIOD = 2108.0;

  // CLOCKS

  logic    rx_clk = 1'b0;
  logic    tx_clk = 1'b0;
  int      tx_ppm = 0;
  realtime tx_period = RX_PERIOD;

  initial forever #(RX_PERIOD / 2.0) rx_clk = ~rx_clk;

  initial begin
    realtime phase;
    void'($value$plusargs("TX_PPM=%d", tx_ppm));
    if (tx_ppm < -200 || tx_ppm > 200) $error("TX_PPM %0d outside -200 to 200", tx_ppm);
    tx_period = RX_PERIOD * (1.0 + tx_ppm / 1.0e6);
    phase = $urandom_range(0, 2107) + $urandom_range(0, 999) / 1000.0;
    #(phase);
    forever #(tx_period / 2.0) tx_clk = ~tx_clk;
  end

  // RESETS AND STATIC INPUTS

  logic rx_rst_n = 1'b1;
  logic tx_rst_n = 1'b1;
  logic partner_rst_n = 1'b1;
  logic test_en = 1'b0;
  logic afe_cdr_lock = 1'b0;

  // DUT

  wire [223:0]  afe_dec;
  wire [111:0]  afe_err;
  wire [6:0]    afe_dac_code;
  wire          psel;
  wire          penable;
  wire          pwrite;
  wire [11:0]   paddr;
  wire [31:0]   pwdata;
  wire [31:0]   prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;
  wire          rx_mission;
  logic [223:0] pcs_tx_sym = '0;
  wire [223:0]  ser_tx_sym;
  wire [6:0]    drv_cm2;
  wire [6:0]    drv_cm1;
  wire [6:0]    drv_c0;
  wire [6:0]    drv_cp1;
  wire          drv_load;
  wire          tx_mission;
  wire [223:0]  partner_sym;
  wire [27:0]   partner_coef;

  blt_top #(
    .BG_MONITOR(BG_MONITOR),
    .CM2_SEARCH(CM2_SEARCH)
  ) u_dut (
    .rx_clk        (rx_clk),
    .rx_rst_n      (rx_rst_n),
    .tx_clk        (tx_clk),
    .tx_rst_n      (tx_rst_n),
    .test_en       (test_en),
    .afe_dec       (afe_dec),
    .afe_err       (afe_err),
    .afe_cdr_lock  (afe_cdr_lock),
    .pcs_link_fault(pcs_link_fault),
    .afe_dac_code  (afe_dac_code),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .rx_mission    (rx_mission),
    .pcs_tx_sym    (pcs_tx_sym),
    .ser_tx_sym    (ser_tx_sym),
    .drv_cm2       (drv_cm2),
    .drv_cm1       (drv_cm1),
    .drv_c0        (drv_c0),
    .drv_cp1       (drv_cp1),
    .drv_load      (drv_load),
    .tx_mission    (tx_mission)
  );

  // LINK PARTNER

  // The partner transmits on rx_clk, which our CDR recovers from it, and
  // receives our serializer output on tx_clk.
  blt_partner u_partner (
    .tx_clk  (rx_clk),
    .tx_rst_n(partner_rst_n),
    .tx_sym  (partner_sym),
    .rx_clk  (tx_clk),
    .rx_rst_n(partner_rst_n),
    .rx_sym  (ser_tx_sym),
    .coef    (partner_coef)
  );

  // FRONT END

  `BLT_AFE u_afe (
    .clk     (rx_clk),
    .rst_n   (partner_rst_n),
    .tx_sym  (partner_sym),
    .coef    (partner_coef),
    .dac_code(afe_dac_code),
    .dec     (afe_dec),
    .err     (afe_err)
  );

  // APB MASTER

  blt_apb_bfm u_apb (
    .pclk   (rx_clk),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
  );

  // PCS SOURCE

  logic [31:0] pcs_count = '0;

  function automatic logic [223:0] pcs_word(logic [31:0] count);
    logic [223:0] word;
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] phase;
      phase = 2'(count + 32'(l));
      word[2*l +: 2] = {phase[1], count[l % 32]};
    end
    return word;
  endfunction

  always @(posedge tx_clk) begin
    pcs_count  <= pcs_count + 32'd1;
    pcs_tx_sym <= pcs_word(pcs_count + 32'd1);
  end

  // SERIALIZER MONITOR

  blt_tx_monitor u_txmon (
    .tx_clk    (tx_clk),
    .tx_rst_n  (tx_rst_n),
    .ser_tx_sym(ser_tx_sym),
    .pcs_count (pcs_count),
    .tx_mission(tx_mission)
  );

  // ERROR ACCOUNTING

  int     errors = 0;
  longint max_cycles = 0;
  longint cycle = 0;

  always @(posedge rx_clk) cycle++;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic int bench_errors();
    return errors + u_apb.errors + u_txmon.errors + u_dut.u_top_checker.failures + u_partner.causality_errors;
  endfunction

  task automatic finish_test();
    int total;
    total = total_errors();
    show_summary();
    if (total == 0) $display("TEST %s PASSED", test_name);
    else begin
      $error("%0d errors", total);
      $display("TEST %s FAILED (%0d errors)", test_name, total);
    end
    $finish;
  endtask

  task automatic watchdog();
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    $error("watchdog: %0d cycles without an end", max_cycles);
    watchdog_report();
    $display("TEST %s FAILED (%0d errors)", test_name, total_errors() + 1);
    $finish;
  endtask

  // RESET AND WAIT HELPERS

  task automatic rx_cycles(input int count);
    repeat (count) @(posedge rx_clk);
  endtask

  task automatic tx_cycles(input int count);
    repeat (count) @(posedge tx_clk);
  endtask

  // Resets start high and fall after time 0, so every asynchronous reset
  // sees an edge.
  task automatic power_on();
    #10;
    rx_rst_n = 1'b0;
    tx_rst_n = 1'b0;
    partner_rst_n = 1'b0;
    rx_cycles(6);
    partner_rst_n = 1'b1;
    rx_cycles(4);
    #($urandom_range(0, 2000));
    rx_rst_n = 1'b1;
    #($urandom_range(0, 2000));
    tx_rst_n = 1'b1;
    afe_cdr_lock = 1'b1;
    if (PARTNER_CAUSALITY) u_partner.check_causality = 1;
    rx_cycles(4);
  endtask

  task automatic wait_partner_lock(input longint timeout_cycles);
    longint start;
    start = cycle;
    while (!u_partner.rx_locked) begin
      if (cycle - start > timeout_cycles) begin
        check(0, "partner receiver never locked");
        break;
      end
      rx_cycles(12);
    end
  endtask

  task automatic wait_dut_state(input int wanted, input longint timeout_cycles);
    logic [31:0] status;
    longint      start;
    start = cycle;
    forever begin
      u_apb.read(REG_STATUS, status);
      if (status[2:0] == wanted) break;
      if (cycle - start > timeout_cycles) begin
        check(0, $sformatf("supervisor state %0d not reached, still %0d", wanted, status[2:0]));
        break;
      end
      rx_cycles(STATE_POLL_CYCLES);
    end
  endtask

  task automatic wait_dut_lock(input longint timeout_cycles);
    logic [31:0] status;
    longint      start;
    start = cycle;
    forever begin
      u_apb.read(REG_STATUS, status);
      if (status[8]) break;
      if (cycle - start > timeout_cycles) begin
        check(0, "receive lock not reached");
        break;
      end
      rx_cycles(LOCK_POLL_CYCLES);
    end
  endtask
