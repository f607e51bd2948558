`timescale 1ps / 1fs

`define BLT_AFE blt_afe_model

module tb_link #(
  parameter int BG_MONITOR = 1,
  parameter int CM2_SEARCH = 1
);

  localparam bit PARTNER_CAUSALITY = 0;
  localparam int LOCK_POLL_CYCLES = 24;
  localparam int STATE_POLL_CYCLES = 24;

  string test_name = "";
  logic  pcs_link_fault = 1'b0;

  `include "blt_bench.svh"

  // FRONT-END ROW STAMP

  // The front end numbers its record rows by its edges since reset and
  // holds the number of the next edge's row between edges. A register write
  // takes effect in the cycle after its access phase, so an EYE_CMD START
  // sampled at edge k reaches the eye monitor in cycle T = k + 1 and the
  // first row of dwell 0 (cycle S_0 = T + 1) is row k + 2.
  longint afe_edge = 0;
  longint eye_start_row = -1;
  int     eye_starts = 0;

  always @(negedge rx_clk) afe_edge = u_afe.word_index;

  always @(posedge rx_clk) begin
    if (psel && penable && pwrite && pready && {paddr[11:2], 2'b00} == REG_EYE_CMD && pwdata[0]) begin
      @(negedge rx_clk);
      eye_start_row = u_afe.word_index + 1;
      eye_starts++;
    end
  end

  // BUS AND INTERRUPT PROBES

  // Edge numbers of the last completed accesses and of the last rise and
  // fall of irq, each taken from the values sampled at that edge.
  longint      edge_count = 0;
  longint      write_edge [logic [11:0]];
  longint      read_edge [logic [11:0]];
  longint      irq_rise_edge = -1;
  longint      irq_fall_edge = -1;
  logic        irq_seen = 1'b0;
  int          pready_errors = 0;
  int          rx_released = 0;          // rising edges since rx_rst_n rose

  always @(posedge rx_clk) begin
    edge_count++;
    if (psel && penable && pready) begin
      if (pwrite) write_edge[{paddr[11:2], 2'b00}] = edge_count;
      else read_edge[{paddr[11:2], 2'b00}] = edge_count;
    end
    if (irq === 1'b1 && irq_seen !== 1'b1) irq_rise_edge = edge_count;
    if (irq === 1'b0 && irq_seen === 1'b1) irq_fall_edge = edge_count;
    irq_seen = irq;
  end

  // TEST SELECTION

  // The group is the test file that knows the +TEST name. It is set at time 0,
  // before any test step runs.
  typedef enum {GROUP_NONE, GROUP_TRAIN, GROUP_RECOVERY, GROUP_REGS} test_group_t;

  test_group_t test_group = GROUP_NONE;

  // PREADY AGAINST THE RECEIVE RESET

  // The logic leaves reset on the second rising edge after rx_rst_n rises,
  // so PREADY is sampled low at the first two edges and high from the third.
  // Only the reset test holds the third edge to that, so that the other tests
  // keep their own findings apart. The check belongs to the register tests.
  bit          pready_exact = 0;

  always @(posedge rx_clk) begin
    if (rx_rst_n !== 1'b1) rx_released = 0;
    else if (rx_released < 1000) rx_released++;
    if (test_group == GROUP_REGS) begin
      if (rx_rst_n === 1'b1 && rx_released >= (pready_exact ? 3 : 4) && pready !== 1'b1) begin
        pready_errors++;
        $error("PREADY %b outside receive reset, edge %0d after rx_rst_n rose", pready, rx_released);
      end
      if ((rx_rst_n === 1'b0 || rx_released inside {[1:2]}) && pready !== 1'b0) begin
        pready_errors++;
        $error("PREADY %b in receive reset", pready);
      end
    end
  end

  // ERROR ACCOUNTING

  string out_prefix = "build/train/run";

  function automatic int total_errors();
    return bench_errors() + pready_errors;
  endfunction

  function automatic void show_summary();
    $display("cycles %0d, serializer frames %0d, PCS words %0d", cycle, u_txmon.frames, u_txmon.pcs_words);
  endfunction

  task automatic watchdog_report();
    close_results();
  endtask

  // REGISTER ACCESS

  // The register tests step 1 ps past the access edge, so that the bus
  // probes have counted it. The other tests keep their access timing.
  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    u_apb.read(address, data);
    if (test_group == GROUP_REGS) #1;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    u_apb.write(address, data);
    if (test_group == GROUP_REGS) #1;
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] expected, input logic [31:0] mask,
                            input string what);
    logic [31:0] data;
    read_reg(address, data);
    check((data & mask) == (expected & mask), $sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h",
                                                        what, data, expected, mask));
  endtask

  // STATUS POLLING

  task automatic dut_status(output logic [31:0] status);
    u_apb.read(REG_STATUS, status);
  endtask

  function automatic int tap_of(logic [27:0] bus, int t);
    return int'($signed(bus[7*t +: 7]));
  endfunction

  // PARTNER SETUP

  // The partner takes the specification's presets and limits, as carried by
  // the field include.
  task automatic partner_defaults();
    logic [COEF_BUS_W-1:0] table_row [4];
    table_row[0] = PRESET0_INIT;
    table_row[1] = PRESET1_INIT;
    table_row[2] = PRESET2_INIT;
    table_row[3] = PRESET3_INIT;
    for (int p = 0; p < 4; p++)
      for (int t = 0; t < 4; t++) u_partner.preset_tab[p][t] = table_row[p][COEF_W*t +: COEF_W];
    for (int t = 0; t < 4; t++) u_partner.pc[t] = table_row[0][COEF_W*t +: COEF_W];
    u_partner.lim_min[0] = CM2_MIN_INIT;
    u_partner.lim_max[0] = CM2_MAX_INIT;
    u_partner.lim_min[1] = CM1_MIN_INIT;
    u_partner.lim_max[1] = CM1_MAX_INIT;
    u_partner.lim_min[2] = C0_MIN_INIT;
    u_partner.lim_max[2] = C0_MAX_INIT;
    u_partner.lim_min[3] = CP1_MIN_INIT;
    u_partner.lim_max[3] = CP1_MAX_INIT;
    u_partner.sum_max = SUM_MAX_INIT;
  endtask

  // The partner side of the ready exchange: READY once ours is seen, mission
  // after its own wait.
  task automatic partner_finish();
    wait (u_partner.rx_sts[STS_READY_BIT] == 1'b1);
    u_partner.wait_tx_frames(2);
    u_partner.set_ready(1);
    u_partner.wait_tx_frames(16);
    u_partner.set_mode(u_partner.PM_MISSION);
  endtask

  // RESULT FILE

  int result_fd = 0;

  task automatic open_results();
    result_fd = $fopen({out_prefix, ".txt"}, "w");
    if (result_fd == 0) check(0, $sformatf("cannot write %s.txt", out_prefix));
    else $fdisplay(result_fd, "test %s", test_name);
  endtask

  task automatic put_result(input string line);
    if (result_fd != 0) $fdisplay(result_fd, "%s", line);
    $display("result: %s", line);
  endtask

  task automatic close_results();
    if (result_fd != 0) begin
      $fdisplay(result_fd, "errors %0d", total_errors());
      $fclose(result_fd);
    end
  endtask

  // TESTS

  `include "train_tests.svh"
  `include "recovery_tests.svh"
  `include "regs_tests.svh"

  // Each file's cycle limit is 0 for a name it does not know.
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("OUT=%s", out_prefix));
    if (train_cycles(test_name) > 0) begin
      test_group = GROUP_TRAIN;
      max_cycles = train_cycles(test_name);
    end else if (recovery_cycles(test_name) > 0) begin
      test_group = GROUP_RECOVERY;
      max_cycles = recovery_cycles(test_name);
    end else if (regs_cycles(test_name) > 0) begin
      test_group = GROUP_REGS;
      max_cycles = regs_cycles(test_name);
    end else max_cycles = 100000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    case (test_group)
      GROUP_TRAIN:    run_train_test(test_name);
      GROUP_RECOVERY: run_recovery_test(test_name);
      GROUP_REGS:     run_regs_test(test_name);
      default:        check(0, $sformatf("unknown test %s", test_name));
    endcase
    close_results();
    finish_test();
  end

  initial watchdog();

endmodule
