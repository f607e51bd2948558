// COMMON STEPS

// Start time of our last training frame at the serializer port.
realtime our_frame_start = 0;
always @(posedge tx_clk) if (tx_rst_n && u_txmon.frame_word == 0) our_frame_start = $realtime - tx_period;

function automatic longint default_cycles(string name);
  case (name)
    "hs_case":        return 400000;
    "offset_sweep":   return 250000;
    "crc_handshake":  return 120000;
    "silent_partner": return 400000;
    "ppm_traffic":    return 300000;
    "rx_reset_sweep": return 300000;
    "tx_reset_sweep": return 300000;
    "reply_latency":  return 150000;
    "handover":       return 400000;
    "retrain":        return 400000;
    "random_start":   return 200000;
    "restart_causes": return 400000;
    "hs_stress":      return 200000;
    "restart_in_handshake": return 600000;
    "refusal_at_load": return 150000;
    "limit_lowered_in_flight": return 100000;
    default:          return 100000;
  endcase
endfunction

// Brings up both sides: partner frames locked at our deframer and ours at
// the partner, with the partner's request field at hold.
task automatic link_up();
  power_on();
  u_apb.expect_read(REG_ID, BLT_ID_VALUE);
  u_apb.expect_read(REG_BUILD, {8'h0, 4'd12, 4'd7, 8'd112, 6'd0, CM2_SEARCH[0], BG_MONITOR[0]});
  wait_dut_lock(20000);
  wait_partner_lock(20000);
  u_partner.wait_good_frames(2);
endtask

// Waits until our deframer has counted a lock loss since the given count and
// has locked again.
task automatic wait_relock(input logic [15:0] losses_before, input int timeout_cycles);
  logic [31:0] losses;
  longint      start;
  start = cycle;
  forever begin
    u_apb.read(REG_CNT_LOSS, losses);
    if (losses[15:0] != losses_before) break;
    if (cycle - start > timeout_cycles) begin
      check(0, "no lock loss after the marker moved");
      break;
    end
    rx_cycles(12);
  end
  wait_dut_lock(timeout_cycles);
endtask

task automatic partner_handshake(input int command, input int tap, input int index, input int expected,
                                 input logic [27:0] coefficients);
  int result;
  u_partner.hs_request(command, tap, index, result);
  check(result == expected, $sformatf("partner request %0d tap %0d index %0d: result %0d, expected %0d",
                                      command, tap, index, result, expected));
  if (expected != RES_FAILED) begin
    // A transmit reset holds the driver at its reset values until the bundle
    // is sent again, so the wait is longer just after one.
    int limit;
    limit = (cycle - last_tx_reset < 400) ? 400 : 24;
    for (int waited = 0; waited < limit && drv_bus != coefficients; waited++) tx_cycles(1);
    check(drv_bus == coefficients, $sformatf("driver %h after partner request %0d tap %0d, expected %h",
                                             drv_bus, command, tap, coefficients));
  end
endtask

function automatic logic [27:0] preset_bus(int index);
  case (index)
    0: return coef_bus(0, 0, 40, 0);
    1: return coef_bus(0, -6, 40, 0);
    2: return coef_bus(0, -10, 34, -2);
    default: return coef_bus(2, -12, 30, -4);
  endcase
endfunction

function automatic logic [27:0] step_bus(logic [27:0] bus, int tap, int delta);
  logic [27:0] result;
  result = bus;
  result[7*tap +: 7] = 7'(tap_value(bus, tap) + delta);
  return result;
endfunction

// HANDSHAKE CASES

// One step of a case: the partner sends the request field, and the status in
// our frames and our coefficients must match the reference model from the
// second frame that starts after receipt.
task automatic case_field(input logic [15:0] request, input logic [7:0] statuses, input bit valid,
                          input logic [27:0] coefficients);
  realtime     sent;
  logic [15:0] second;
  logic [15:0] third;
  u_partner.send_field(request, sent);
  if (valid) drv_allowed.push_back(coefficients);
  u_partner.wait_frames_after(sent + (AFE_LATENCY + 1) * RX_PERIOD + tx_period, 2, second);
  u_partner.wait_good_frames(1);
  third = u_partner.rx_sts;
  check(second[7:0] == statuses && third[7:0] == statuses,
        $sformatf("field %h: status %h then %h, expected %h", request, second[7:0], third[7:0], statuses));
  if (valid)
    check(drv_bus == coefficients, $sformatf("field %h: driver %h, expected %h", request, drv_bus, coefficients));
  expect_local(coefficients, valid, statuses);
  u_apb.expect_read(REG_RX_FIELDS, {16'h0, request}, 32'h0000_FFFF);
  u_apb.expect_read(REG_TX_FIELDS, {7'h0, 1'b0, statuses, 16'h0}, 32'h01FF_0000);
  while (drv_allowed.size() > 2) void'(drv_allowed.pop_front());
endtask

task automatic run_case(input string name);
  string       directory;
  string       path;
  int          file;
  string       line;
  string       keyword;
  string       field_lines [$];
  string       sw_lines [$];
  int          steps;
  directory = "dv/tests/cases/handshake";
  void'($value$plusargs("CASE_DIR=%s", directory));
  path = {directory, "/", name, ".txt"};
  file = $fopen(path, "r");
  if (file == 0) begin
    check(0, $sformatf("case file %s cannot be read", path));
    return;
  end
  while ($fgets(line, file)) begin
    if (line.len() < 2 || line[0] == "#") continue;
    void'($sscanf(line, "%s", keyword));
    if (keyword == "sw") sw_lines.push_back(line);
    else field_lines.push_back(line);
  end
  $fclose(file);
  check(field_lines.size() > 0 && sw_lines.size() > 0, $sformatf("case %s is empty", name));

  drv_allowed.delete();
  drv_allowed.push_back(drv_bus);
  drv_check_on = 1;
  steps = 0;

  fork
    // the partner's requests to our responder
    foreach (field_lines[i]) begin
      int unsigned address;
      int unsigned data;
      int unsigned request;
      int unsigned statuses;
      int          valid;
      int          c [4];
      void'($sscanf(field_lines[i], "%s", keyword));
      if (keyword == "write") begin
        void'($sscanf(field_lines[i], "%s %h %h", keyword, address, data));
        write_reg(12'(address), data);
      end else begin
        void'($sscanf(field_lines[i], "%s %h %h %d %d %d %d %d", keyword, request, statuses, valid,
                      c[0], c[1], c[2], c[3]));
        case_field(16'(request), 8'(statuses), valid[0], coef_bus(c[0], c[1], c[2], c[3]));
        steps++;
      end
    end

    // our software requests to the partner
    foreach (sw_lines[i]) begin
      int command;
      int tap;
      int index;
      int expected;
      int result;
      int c [4];
      void'($sscanf(sw_lines[i], "%s %d %d %d %d %d %d %d %d", keyword, command, tap, index, expected,
                    c[0], c[1], c[2], c[3]));
      sw_request(command, tap, index, result);
      check(result == expected, $sformatf("software request %0d tap %0d index %0d: result %0d, expected %0d",
                                          command, tap, index, result, expected));
      check(partner_coef == coef_bus(c[0], c[1], c[2], c[3]),
            $sformatf("software request %0d tap %0d: partner %h, expected %h", command, tap, partner_coef,
                      coef_bus(c[0], c[1], c[2], c[3])));
      steps++;
    end
  join
  drv_check_on = 0;

  // completed handshakes: every successful software request, and at most every one
  begin
    logic [31:0] count;
    int          succeeded;
    succeeded = 0;
    foreach (sw_lines[i]) begin
      int fields [8];
      void'($sscanf(sw_lines[i], "%s %d %d %d %d", keyword, fields[0], fields[1], fields[2], fields[3]));
      if (fields[3] != RES_FAILED) succeeded++;
    end
    u_apb.read(REG_CNT_HSHAKE, count);
    check(count[15:0] >= 16'(succeeded) && count[15:0] <= 16'(sw_lines.size()),
          $sformatf("CNT_HSHAKE %0d for %0d software requests, %0d successful", count[15:0], sw_lines.size(), succeeded));
  end
  $display("case %s: %0d steps, %0d driver loads", name, steps, drv_loads);
endtask

task automatic test_hs_case();
  string name;
  name = "limits";
  void'($value$plusargs("CASE=%s", name));
  link_up();
  run_case(name);
endtask

// OFFSET SWEEP

task automatic test_offset_sweep();
  logic [27:0] expected;
  logic [31:0] losses;
  link_up();
  partner_handshake(CMD_PRESET, 0, 2, RES_UPDATED, preset_bus(2));
  expected = preset_bus(2);
  for (int lane = 0; lane < LANES; lane++) begin
    int step;
    step = (lane % 2) ? -1 : 1;
    u_apb.read(REG_CNT_LOSS, losses);
    u_partner.set_offset(lane);
    if (lane != 0) wait_relock(losses[15:0], 20000);
    partner_handshake(step > 0 ? CMD_INC : CMD_DEC, TAP_CM1, 0, RES_UPDATED, step_bus(expected, TAP_CM1, step));
    expected = step_bus(expected, TAP_CM1, step);
  end
  u_apb.read(REG_CNT_LOSS, losses);
  check(losses[15:0] >= 16'd100, $sformatf("only %0d lock losses over the offset sweep", losses[15:0]));
endtask

// CRC ERRORS INSIDE A HANDSHAKE

task automatic test_crc_handshake();
  logic [27:0] expected;
  logic [31:0] crc_count;
  int          corrupted;
  link_up();
  partner_handshake(CMD_PRESET, 0, 0, RES_UPDATED, preset_bus(0));
  expected = preset_bus(0);
  drv_allowed.delete();
  drv_allowed.push_back(expected);
  drv_check_on = 1;
  u_apb.write(REG_CNT_CRC, 0);
  corrupted = u_partner.tx_corrupted;

  // frames of the request level, of the hold after it, and both
  for (int position = 0; position < 10; position++) begin
    int tap;
    int step;
    int result;
    int unsigned applied;
    tap = (position / 2) % 4;
    step = (position % 2) ? -1 : 1;
    case (position)
      0: u_partner.corrupt_req_mask = 32'b1;
      1: u_partner.corrupt_req_mask = 32'b10;
      2: u_partner.corrupt_req_mask = 32'b11;
      3: u_partner.corrupt_req_mask = 32'b111;
      4: u_partner.corrupt_hold_mask = 32'b1;
      5: u_partner.corrupt_hold_mask = 32'b10;
      6: u_partner.corrupt_hold_mask = 32'b11;
      7: begin
        u_partner.corrupt_req_mask = 32'b1;
        u_partner.corrupt_hold_mask = 32'b1;
      end
      8: u_partner.corrupt_req_mask = 32'b101;
      default: u_partner.corrupt_hold_mask = 32'b111;
    endcase
    drv_allowed.push_back(step_bus(expected, tap, step));
    applied = drv_loads;
    partner_handshake(step > 0 ? CMD_INC : CMD_DEC, tap, 0, RES_UPDATED, step_bus(expected, tap, step));
    u_partner.corrupt_req_mask = 0;
    u_partner.corrupt_hold_mask = 0;
    expected = step_bus(expected, tap, step);
    void'(drv_allowed.pop_front());
    u_partner.wait_good_frames(3);
    check(drv_bus == expected, $sformatf("position %0d: driver %h, expected %h", position, drv_bus, expected));
    check(drv_loads - applied == 1, $sformatf("position %0d: %0d driver loads", position, drv_loads - applied));
    expect_local(expected, 1, 8'h00);
  end
  u_apb.read(REG_CNT_CRC, crc_count);
  check(crc_count[15:0] == 16'(u_partner.tx_corrupted - corrupted),
        $sformatf("CNT_CRC %0d, corrupted %0d", crc_count[15:0], u_partner.tx_corrupted - corrupted));

  // a standing request through lock loss, re-lock and a supervisor restart
  begin
    logic [31:0] losses;
    logic [15:0] unused;
    realtime     sent;
    expected = step_bus(expected, TAP_C0, 1);
    drv_allowed.push_back(expected);
    u_partner.send_field(16'h0010, sent);                        // c(0) increment
    u_partner.wait_frames_after(sent, 3, unused);
    check(drv_bus == expected, $sformatf("standing request: driver %h, expected %h", drv_bus, expected));
    u_apb.read(REG_CNT_LOSS, losses);
    u_partner.delay_words(5);
    wait_relock(losses[15:0], 20000);
    u_partner.wait_good_frames(4);
    write_reg(REG_CTRL, 32'h1);
    rx_cycles(12 * 4);
    write_reg(REG_CTRL, 32'h2);
    rx_cycles(12 * 4);
    write_reg(REG_CTRL, 32'h4);
    rx_cycles(12 * 4);
    check(drv_bus == expected, $sformatf("standing request applied again: driver %h", drv_bus));
    expect_local(expected, 1, 8'h10);
    u_partner.send_field(16'h0000, sent);
    u_partner.wait_frames_after(sent, 3, unused);
    expect_local(expected, 1, 8'h00);
  end

  // a standing preset through a receive reset takes no edge
  begin
    logic [15:0] unused;
    realtime     sent;
    expected = preset_bus(2);
    drv_allowed.push_back(expected);
    u_partner.send_field(16'h0500, sent);                        // preset 2
    u_partner.wait_frames_after(sent, 3, unused);
    check(drv_bus == expected, $sformatf("preset 2: driver %h", drv_bus));
    rx_reset_pulse(5, 1);
    wait_dut_lock(20000);
    u_partner.wait_good_frames(4);
    expect_local(coef_bus(0, 0, 0, 0), 0, 8'h00);
    u_partner.send_field(16'h0000, sent);
    u_partner.wait_frames_after(sent, 3, unused);
    expect_local(coef_bus(0, 0, 0, 0), 0, 8'h00);
    expected = preset_bus(3);
    drv_allowed.push_back(expected);
    u_partner.send_field(16'h0700, sent);                        // preset 3
    u_partner.wait_frames_after(sent, 3, unused);
    expect_local(expected, 1, 8'h55);
    check(drv_bus == expected, $sformatf("preset 3 after receive reset: driver %h", drv_bus));
    u_partner.send_field(16'h0000, sent);
    u_partner.wait_frames_after(sent, 3, unused);
  end

  // lock and loss thresholds from LOCK_CFG, 0 acting as 1
  begin
    logic [31:0] losses;
    logic [31:0] after;
    write_reg(REG_LOCK_CFG, 32'h42);                            // good 2, bad 4
    u_apb.read(REG_CNT_LOSS, losses);
    u_partner.corrupt_next = 3;
    u_partner.wait_tx_frames(8);
    u_apb.read(REG_CNT_LOSS, after);
    check(after[15:0] == losses[15:0], "lock lost after three bad frames with LOSS_BAD 4");
    u_partner.corrupt_next = 4;
    u_partner.wait_tx_frames(8);
    u_apb.read(REG_CNT_LOSS, after);
    check(after[15:0] == losses[15:0] + 16'd1, "lock kept after four bad frames with LOSS_BAD 4");
    wait_dut_lock(20000);
    write_reg(REG_LOCK_CFG, 32'h00);
    u_apb.read(REG_CNT_LOSS, losses);
    u_partner.corrupt_next = 1;
    u_partner.wait_tx_frames(4);
    u_apb.read(REG_CNT_LOSS, after);
    check(after[15:0] == losses[15:0] + 16'd1, "lock kept after a bad frame with LOSS_BAD 0");
    wait_dut_lock(20000);
    write_reg(REG_LOCK_CFG, 32'h43);
    u_partner.wait_good_frames(2);
  end

  // our requests with the partner dropping our frames at each position
  for (int position = 0; position < 6; position++) begin
    int result;
    int unsigned applied;
    logic [27:0] partner_before;
    partner_before = partner_coef;
    applied = u_partner.resp_applied;
    if (position < 3) u_partner.rx_drop_req_mask = 32'b1 << position;
    else u_partner.rx_drop_hold_mask = 32'b1 << (position - 3);
    sw_request((position == 0) ? CMD_PRESET : ((position % 2) ? CMD_INC : CMD_DEC), TAP_CM1, 2, result);
    u_partner.rx_drop_req_mask = 0;
    u_partner.rx_drop_hold_mask = 0;
    check(result == RES_UPDATED, $sformatf("dropped position %0d: result %0d", position, result));
    check(u_partner.resp_applied - applied == 1,
          $sformatf("dropped position %0d: partner applied %0d times", position, u_partner.resp_applied - applied));
  end
  check(partner_coef == step_bus(preset_bus(2), TAP_CM1, 1), $sformatf("partner %h after dropped frames", partner_coef));
  drv_check_on = 0;
endtask

// SILENT PARTNER

task automatic test_silent_partner();
  logic [31:0] data;
  int          result;
  int          state;
  int          cause;
  int          restarts;
  bit          locked;
  int          presets_seen [$];
  link_up();

  // a partner that stops answering: timeouts, retries, failed result
  write_reg(REG_REQ_TIMER, (32'd3 << 16) | 32'd8);
  sw_request(CMD_PRESET, 0, 0, result);
  check(result == RES_UPDATED, "preset before the partner stopped answering");
  u_partner.resp_frozen = 1;
  write_reg(REG_CNT_TIMEOUT, 0);
  write_reg(REG_CNT_RETRY, 0);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  sw_request(CMD_INC, TAP_CP1, 0, result);
  check(result == RES_FAILED, $sformatf("unanswered request result %0d", result));
  u_apb.expect_read(REG_CNT_TIMEOUT, 32'd4, 32'hFFFF);
  u_apb.expect_read(REG_CNT_RETRY, 32'd3, 32'hFFFF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h10, 32'h10);
  check(partner_coef == preset_bus(0), "partner changed while not answering");
  u_partner.resp_frozen = 0;
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_IRQ_ENABLE, 32'h10);
  rx_cycles(2);
  check(!irq, "irq set with nothing pending");
  sw_request(CMD_INC, TAP_CP1, 0, result);
  check(result == RES_UPDATED && partner_coef == step_bus(preset_bus(0), TAP_CP1, 1), "request after the partner returned");
  rx_cycles(2);
  check(irq, "no irq after a software request with its interrupt enabled");
  write_reg(REG_IRQ_STATUS, 32'h10);
  rx_cycles(2);
  check(!irq, "irq still set after the clear");
  write_reg(REG_IRQ_ENABLE, 32'h00);

  // a partner that answers maximum away from its limit
  u_partner.force_answer[TAP_CM2] = STS_MAXIMUM;
  sw_request(CMD_INC, TAP_CM2, 0, result);
  check(result == RES_MAXIMUM && partner_coef == step_bus(preset_bus(0), TAP_CP1, 1),
        $sformatf("forced maximum gave %0d", result));
  u_partner.force_answer[TAP_CM2] = 2'b00;

  // a retry keeps the same level: hold, then one request level, then hold
  begin
    int phase;
    u_partner.resp_frozen = 1;
    u_partner.log_req.delete();
    u_partner.log_enable = 1;
    sw_request(CMD_DEC, TAP_CM1, 0, result);
    u_partner.wait_good_frames(3);
    u_partner.log_enable = 0;
    u_partner.resp_frozen = 0;
    check(result == RES_FAILED, $sformatf("unanswered decrement result %0d", result));
    phase = 0;
    foreach (u_partner.log_req[i]) begin
      logic [15:0] request;
      request = u_partner.log_req[i];
      if (phase == 0 && request != 16'h0) phase = 1;
      if (phase == 1 && request == 16'h0) phase = 2;
      if ((phase == 1 && request != 16'h0008) || (phase == 2 && request != 16'h0)) begin
        check(0, $sformatf("request %h during retries", request));
        break;
      end
    end
    check(phase == 2, "no request level seen during retries");
  end

  // GO while busy is refused, START aborts the request in flight
  begin
    logic [31:0] data;
    bit          error;
    u_partner.resp_frozen = 1;
    u_apb.write(REG_SW_REQ, (32'd1 << 31) | 32'(CMD_INC << 2) | 32'(TAP_C0));
    rx_cycles(40);
    u_apb.write_expect_error(REG_SW_REQ, (32'd1 << 31) | 32'(CMD_DEC << 2) | 32'(TAP_C0));
    u_apb.expect_read(REG_SW_RESULT, 32'h100, 32'h100);
    u_apb.write(REG_CTRL, 32'h1);
    rx_cycles(4);
    u_apb.read(REG_SW_RESULT, data);
    check(data[8] == 1'b0 && data[2:0] == RES_FAILED, $sformatf("SW_RESULT %h after START", data));
    dut_state(state, cause, restarts, locked);
    check(state == SUP_TRAIN || state == SUP_LOCAL_DONE, $sformatf("state %0d after START", state));
    u_apb.write_expect_error(REG_SW_REQ, (32'd1 << 31) | 32'(CMD_PRESET << 2));
    u_partner.resp_frozen = 0;
    u_apb.write(REG_CTRL, 32'h4);
    wait_dut_state(SUP_IDLE, 4000);
    check(partner_coef == step_bus(preset_bus(0), TAP_CP1, 1), "partner changed by the aborted requests");
  end

  // a silent partner during training: lock timeouts, blind presets, failed
  write_reg(REG_LOCK_TIMER, 32'd24);
  write_reg(REG_RESTART_CFG, 32'd2);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_RESTART, 0);
  u_partner.go_silent();
  rx_cycles(12 * 8);
  u_partner.log_req.delete();
  u_partner.log_enable = 1;
  write_reg(REG_CTRL, 32'h1);                  // START, CLIMB_EN 0
  wait_dut_state(SUP_FAILED, 60000);
  dut_state(state, cause, restarts, locked);
  check(state == SUP_FAILED && cause == CAUSE_NO_LOCK && restarts == 3,
        $sformatf("silent partner: state %0d cause %0d restarts %0d", state, cause, restarts));
  u_apb.expect_read(REG_CNT_RESTART, 32'd3, 32'hFFFF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h06, 32'h06);
  foreach (u_partner.log_req[i]) begin
    logic [15:0] request;
    request = u_partner.log_req[i];
    if (request[REQ_PRESET_BIT] && (presets_seen.size() == 0 || presets_seen[$] != int'(request[10:9])))
      presets_seen.push_back(int'(request[10:9]));
  end
  u_partner.log_enable = 0;
  check(presets_seen.size() == 2 && presets_seen[0] == 0 && presets_seen[1] == 1,
        $sformatf("blind preset indices %p, expected 0 then 1", presets_seen));

  // each blind preset lasts BLIND_SLOTS slots (8), one frame each
  begin
    int run;
    run = 0;
    foreach (u_partner.log_req[i]) begin
      if (u_partner.log_req[i][REQ_PRESET_BIT]) run++;
      else if (run > 0) begin
        check(run >= 7 && run <= 9, $sformatf("blind preset sent in %0d frames", run));
        run = 0;
      end
    end
  end

  // back to life: START clears the count and training finishes
  u_partner.resume();
  wait_partner_lock(20000);
  write_reg(REG_CTRL, 32'h1);
  wait_dut_state(SUP_LOCAL_DONE, 40000);
  dut_state(state, cause, restarts, locked);
  check(restarts == 0, $sformatf("restart count %0d after START", restarts));

  // silence after lock in training with the climber on: lock lost restarts
  write_reg(REG_CTRL, 32'h4);                  // STOP
  wait_dut_state(SUP_IDLE, 4000);
  write_reg(REG_CTRL, 32'h11);                 // START, CLIMB_EN 1
  wait_dut_state(SUP_TRAIN, 4000);
  rx_cycles(12 * 40);
  u_partner.go_silent();
  begin
    longint start;
    start = cycle;
    do begin
      rx_cycles(24);
      dut_state(state, cause, restarts, locked);
    end while (restarts == 0 && cycle - start < 20000);
  end
  check(restarts >= 1 && (cause == CAUSE_LOCK_LOSS || cause == CAUSE_NO_LOCK),
        $sformatf("silence in training: cause %0d restarts %0d", cause, restarts));
  u_apb.expect_read(REG_IRQ_STATUS, 32'h0C, 32'h0C);
  write_reg(REG_CTRL, 32'h4);
  u_partner.resume();
  wait_dut_state(SUP_IDLE, 4000);
endtask

// WORST CLOCK OFFSET WITH RESETS UNDER TRAFFIC

task automatic traffic(input int rounds, input int seed, inout logic [27:0] expected, inout logic [27:0] partner_expected);
  int unsigned state;
  state = seed;
  for (int round = 0; round < rounds; round++) begin
    int tap;
    int our_tap;
    state = state * 1103515245 + 12345;
    tap = (state >> 16) % 4;
    our_tap = (state >> 20) % 4;
    fork
      begin
        partner_handshake(CMD_INC, tap, 0, RES_UPDATED, step_bus(expected, tap, 1));
        partner_handshake(CMD_DEC, tap, 0, RES_UPDATED, expected);
      end
      begin
        int result;
        sw_request(CMD_DEC, our_tap, 0, result);
        check(result == RES_UPDATED && partner_coef == step_bus(partner_expected, our_tap, -1),
              $sformatf("software decrement tap %0d: result %0d partner %h", our_tap, result, partner_coef));
        sw_request(CMD_INC, our_tap, 0, result);
        check(result == RES_UPDATED && partner_coef == partner_expected,
              $sformatf("software increment tap %0d: result %0d partner %h", our_tap, result, partner_coef));
      end
    join
  end
endtask

task automatic test_ppm_traffic();
  logic [27:0] expected;
  logic [27:0] partner_expected;
  int          result;
  link_up();
  partner_handshake(CMD_PRESET, 0, 0, RES_UPDATED, preset_bus(0));
  sw_request(CMD_PRESET, 0, 1, result);
  expected = preset_bus(0);
  partner_expected = preset_bus(1);
  traffic(6, 11, expected, partner_expected);

  // receive reset while both directions are busy
  fork
    begin
      int partner_result;
      u_partner.req_timeout = 8;
      u_partner.req_retries = 1;
      u_partner.hs_request(CMD_INC, TAP_CM2, 0, partner_result);
    end
    begin
      rx_cycles($urandom_range(30, 140));
      rx_reset_pulse(5, 1);
    end
  join
  u_partner.req_timeout = 32;
  u_partner.req_retries = 3;
  check(drv_bus == expected || drv_bus == step_bus(expected, TAP_CM2, 1),
        $sformatf("driver %h after receive reset", drv_bus));
  expect_local(coef_bus(0, 0, 0, 0), 0, 8'h00);
  wait_dut_lock(20000);
  u_partner.hs_request(CMD_INC, TAP_CP1, 0, result);
  check(result == RES_FAILED, $sformatf("step before a preset after receive reset gave %0d", result));
  partner_handshake(CMD_PRESET, 0, 0, RES_UPDATED, preset_bus(0));
  expected = preset_bus(0);
  traffic(3, 23, expected, partner_expected);

  // transmit reset while both directions are busy
  fork
    traffic(2, 37, expected, partner_expected);
    begin
      rx_cycles($urandom_range(40, 300));
      tx_reset_pulse(6);
    end
  join
  tx_cycles(12 * 6);
  check(drv_bus == expected, $sformatf("driver %h after transmit reset, expected %h", drv_bus, expected));
  traffic(3, 41, expected, partner_expected);
endtask

// RESET OF ONE DOMAIN AT EVERY WORD OF THE FRAME

task automatic test_rx_reset_sweep();
  logic [27:0] expected;
  link_up();
  partner_handshake(CMD_PRESET, 0, 2, RES_UPDATED, preset_bus(2));
  expected = preset_bus(2);
  for (int word = 0; word < FRAME_WORDS; word++) begin
    int          result;
    int          partner_result;
    int unsigned loads;
    u_partner.req_timeout = 6;
    u_partner.req_retries = 1;
    fork
      u_partner.hs_request(CMD_DEC, TAP_CP1, 0, partner_result);
      begin
        @(u_partner.tx_frame_done_ev);
        rx_cycles(word + 2);
        if (word % 2) begin
          rx_reset_pulse(4 + word % 3, 1);
        end else begin
          // a write that starts inside the reset waits for PREADY and lands after it
          fork
            rx_reset_pulse(4 + word % 3, 0);
            begin
              rx_cycles(2);
              write_reg(REG_IRQ_ENABLE, 32'h5A);
              check(rx_rst_n, $sformatf("word %0d: APB write completed inside the receive reset", word));
            end
          join
          u_apb.expect_read(REG_IRQ_ENABLE, 32'h5A);
          write_reg(REG_IRQ_ENABLE, 32'h0);
        end
      end
    join
    loads = drv_loads;
    check(drv_bus == expected || drv_bus == step_bus(expected, TAP_CP1, -1),
          $sformatf("word %0d: driver %h after receive reset", word, drv_bus));
    expected = drv_bus;
    expect_local(coef_bus(0, 0, 0, 0), 0, 8'h00);
    wait_dut_lock(20000);
    u_partner.wait_good_frames(2);
    u_partner.req_timeout = 32;
    u_partner.req_retries = 3;
    check(drv_loads == loads && drv_bus == expected, $sformatf("word %0d: driver loaded without a preset", word));

    // our request engine and the responder both work again
    sw_request(CMD_PRESET, 0, word % 4, result);
    check(result == RES_UPDATED && partner_coef == preset_bus(word % 4),
          $sformatf("word %0d: software preset %0d after reset gave %0d", word, word % 4, result));
    partner_handshake(CMD_PRESET, 0, 2, RES_UPDATED, preset_bus(2));
    expected = preset_bus(2);
  end
endtask

task automatic test_tx_reset_sweep();
  logic [27:0] expected;
  int          result;
  link_up();
  partner_handshake(CMD_PRESET, 0, 3, RES_UPDATED, preset_bus(3));
  expected = preset_bus(3);
  for (int word = 0; word < FRAME_WORDS; word++) begin
    int unsigned loads;
    int unsigned frames;
    fork
      partner_handshake(CMD_PRESET, 0, 3, RES_UPDATED, preset_bus(3));
      begin
        sw_request((word % 2) ? CMD_INC : CMD_DEC, TAP_CM1, 0, result);
      end
      begin
        wait (u_txmon.frame_word == 0);
        tx_cycles(word);
        frames = u_txmon.seed_frames;
        tx_reset_pulse(4 + word % 3);
      end
    join
    expected = preset_bus(3);
    loads = drv_loads;
    tx_cycles(12 * 8);
    check(drv_bus == expected, $sformatf("word %0d: driver %h after transmit reset, expected %h", word, drv_bus, expected));
    check(drv_loads - loads <= 1, $sformatf("word %0d: %0d loads after transmit reset", word, drv_loads - loads));
    check(u_txmon.seed_frames > frames, $sformatf("word %0d: training frames did not restart from the PRBS seed", word));
    wait_partner_lock(20000);
    sw_request(CMD_PRESET, 0, word % 4, result);
    check(result == RES_UPDATED && partner_coef == preset_bus(word % 4),
          $sformatf("word %0d: software preset after transmit reset gave %0d", word, result));
    partner_handshake(CMD_DEC, TAP_CM2, 0, RES_UPDATED, step_bus(expected, TAP_CM2, -1));
    expected = step_bus(expected, TAP_CM2, -1);
  end
endtask

// REPLY LATENCY

task automatic test_reply_latency();
  bit          phases [FRAME_WORDS];
  int          covered;
  int          late;
  logic [27:0] expected;
  link_up();
  partner_handshake(CMD_PRESET, 0, 0, RES_UPDATED, preset_bus(0));
  expected = preset_bus(0);
  covered = 0;
  late = 0;
  for (int attempt = 0; attempt < 48 && covered < FRAME_WORDS; attempt++) begin
    realtime     sent;
    realtime     receipt;
    realtime     frame_start;
    int          phase;
    int          tap;
    int          step;
    int          first;
    int          result;
    logic [15:0] field;
    tap = attempt % 4;
    step = (attempt / 4) % 2 ? -1 : 1;
    begin
      logic [31:0] losses;
      u_apb.read(REG_CNT_LOSS, losses);
      u_partner.delay_words(1 + attempt % 5);
      wait_relock(losses[15:0], 20000);
    end
    u_partner.wait_good_frames(2);

    u_partner.log_start.delete();
    u_partner.log_sts.delete();
    u_partner.log_req.delete();
    u_partner.log_enable = 1;
    field = 16'h0000;
    field[2*tap +: 2] = (step > 0) ? REQ_INC : REQ_DEC;
    u_partner.send_field(field, sent);
    receipt = sent + (AFE_LATENCY + 1) * RX_PERIOD;
    frame_start = our_frame_start;
    phase = int'((receipt - frame_start) / tx_period) % FRAME_WORDS;
    u_partner.wait_good_frames(4);
    u_partner.log_enable = 0;
    first = -1;
    foreach (u_partner.log_start[i]) begin
      if (u_partner.log_start[i] - tx_period > receipt) begin
        first = i;
        break;
      end
    end
    if (first < 0 || first + 1 >= u_partner.log_start.size()) begin
      check(0, $sformatf("phase %0d: no two frames after receipt", phase));
    end else begin
      logic [1:0] status_first;
      logic [1:0] status_second;
      status_first = u_partner.log_sts[first][2*tap +: 2];
      status_second = u_partner.log_sts[first + 1][2*tap +: 2];
      check(status_second == STS_UPDATED,
            $sformatf("phase %0d: status %0d in the second frame after receipt", phase, status_second));
      if (status_first != STS_UPDATED) late++;
      if (!phases[phase]) covered++;
      phases[phase] = 1;
    end
    u_partner.tx_req = 16'h0000;
    u_partner.wait_good_frames(4);
    expected = step_bus(expected, tap, step);
    check(drv_bus == expected, $sformatf("phase %0d: driver %h, expected %h", phase, drv_bus, expected));
  end
  check(covered == FRAME_WORDS, $sformatf("only %0d of 12 frame phases covered", covered));
  $display("reply latency: %0d phases, %0d replies in the second frame", covered, late);
endtask

// HANDOVER TO MISSION

// The partner side of the ready exchange: READY after a delay of frames from
// our READY (or at once when early), mission after its own wait.
task automatic partner_finish(input bit early, input int ready_delay, input int wait_frames);
  if (early) u_partner.set_ready(1);
  wait (u_partner.rx_sts[STS_READY_BIT] == 1'b1);
  if (!early) begin
    u_partner.wait_tx_frames(ready_delay);
    u_partner.set_ready(1);
  end
  u_partner.wait_tx_frames(wait_frames);
  u_partner.set_mode(u_partner.PM_MISSION);
endtask

task automatic expect_mission(input string what);
  int state;
  int cause;
  int restarts;
  bit locked;
  wait_dut_state(SUP_MISSION, 20000);

  // the transmit side switches at its next frame boundary after the bundle crosses
  for (int waited = 0; waited < 48 && !tx_mission; waited++) tx_cycles(1);
  check(rx_mission && tx_mission, $sformatf("%s: rx_mission %0d tx_mission %0d", what, rx_mission, tx_mission));
  u_apb.expect_read(REG_IRQ_STATUS, 32'h01, 32'h01);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  rx_cycles(8);
  u_apb.expect_read(REG_STATUS, 32'h0000_0E00 | 32'(SUP_MISSION), 32'h0000_0E07);   // READY seen, transmit ready, transmit mission
  rx_cycles(12 * 30);
  dut_state(state, cause, restarts, locked);
  check(state == SUP_MISSION, $sformatf("%s: left mission, state %0d cause %0d", what, state, cause));
endtask

task automatic test_handover();
  int state;
  int cause;
  int restarts;
  bit locked;
  link_up();
  write_reg(REG_CTRL, 32'h1);                  // START with CLIMB_EN 0
  for (int skew = -3; skew <= 3; skew++) begin
    bit early;
    early = (skew < 0);
    fork
      partner_finish(early, early ? 0 : skew, 16 + skew);
    join_none
    expect_mission($sformatf("skew %0d", skew));
    wait (u_partner.tx_mode == u_partner.PM_MISSION);
    rx_cycles(12 * 10);
    dut_state(state, cause, restarts, locked);
    check(state == SUP_MISSION, $sformatf("skew %0d: state %0d after the partner entered mission", skew, state));

    // retrain from mission by software
    write_reg(REG_CTRL, 32'h2);
    wait_dut_state(SUP_LOCAL_DONE, 40000);
    dut_state(state, cause, restarts, locked);
    check(cause == CAUSE_SOFTWARE, $sformatf("skew %0d: restart cause %0d", skew, cause));
    wait (u_partner.tx_mode == u_partner.PM_TRAIN);
  end
endtask

task automatic test_retrain();
  int state;
  int cause;
  int restarts;
  bit locked;
  link_up();
  write_reg(REG_FAULT_TIMER, 32'd16);
  write_reg(REG_CTRL, 32'h21);                 // START, FAULT_EN
  fork partner_finish(0, 1, 16); join_none
  expect_mission("first entry");

  // PCS link fault held in mission
  wait (u_partner.tx_mode == u_partner.PM_MISSION);
  rx_cycles(12 * 4);
  pcs_fault_force = 1'b1;
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  pcs_fault_force = 1'b0;
  dut_state(state, cause, restarts, locked);
  check(cause == CAUSE_PARTNER, $sformatf("link fault: restart cause %0d", cause));
  wait (u_partner.tx_mode == u_partner.PM_TRAIN);
  fork partner_finish(0, 2, 16); join_none
  expect_mission("after link fault");

  // partner restart during our wait
  write_reg(REG_CTRL, 32'h22);                 // RESTART, FAULT_EN
  wait (u_partner.tx_mode == u_partner.PM_TRAIN);
  wait_dut_state(SUP_LOCAL_DONE, 40000);
  u_partner.set_ready(1);
  wait_dut_state(SUP_WAIT, 20000);
  u_partner.restart();
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  dut_state(state, cause, restarts, locked);
  check(cause == CAUSE_PARTNER, $sformatf("partner restart in wait: cause %0d", cause));
  fork partner_finish(0, 0, 16); join_none
  expect_mission("after partner restart in wait");

  // partner restart after our mission entry
  wait (u_partner.tx_mode == u_partner.PM_MISSION);
  rx_cycles(12 * 4);
  fault_follows_partner = 1;
  u_partner.restart();
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  dut_state(state, cause, restarts, locked);
  check(cause == CAUSE_PARTNER, $sformatf("partner restart in mission: cause %0d", cause));
  fork partner_finish(0, 3, 16); join_none
  expect_mission("after partner restart in mission");
  fault_follows_partner = 0;
endtask

// RESTART CAUSES AND TIMERS

task automatic test_restart_causes();
  int          state;
  int          cause;
  int          restarts;
  bit          locked;
  logic [31:0] data;
  link_up();

  // the local-done timer counts slots without a good frame: a partner that
  // frames without READY holds us in local done, a silent one restarts us
  write_reg(REG_DONE_TIMER, 32'd40);
  write_reg(REG_CTRL, 32'h1);
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  rx_cycles(12 * 80);
  dut_state(state, cause, restarts, locked);
  check(state == SUP_LOCAL_DONE && restarts == 0,
        $sformatf("local-done timer with the partner framing: state %0d restarts %0d", state, restarts));
  u_partner.go_silent();
  begin
    longint start;
    start = cycle;
    do begin
      rx_cycles(24);
      dut_state(state, cause, restarts, locked);
    end while (restarts == 0 && cycle - start < 12 * 200);
  end
  check(restarts == 1 && cause == CAUSE_TIMER, $sformatf("local-done timer: cause %0d restarts %0d", cause, restarts));
  u_partner.resume();

  // transmit reset in local done restarts, in mission it does not
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  fork
    tx_reset_pulse(20);
    begin
      rx_cycles(12);
      u_apb.expect_read(REG_STATUS, 32'h0, 32'h0400);                 // transmit ready low
    end
  join
  rx_cycles(40);
  dut_state(state, cause, restarts, locked);
  check(restarts == 2 && cause == CAUSE_TX_RESET, $sformatf("transmit reset: cause %0d restarts %0d", cause, restarts));
  u_apb.expect_read(REG_STATUS, 32'h0400, 32'h0400);                   // transmit ready again
  write_reg(REG_DONE_TIMER, 32'd4096);
  wait_dut_state(SUP_LOCAL_DONE, 20000);
  fork partner_finish(1, 0, 16); join_none
  expect_mission("before the transmit reset");
  tx_reset_pulse(5);
  rx_cycles(12 * 20);
  dut_state(state, cause, restarts, locked);
  check(state == SUP_MISSION && restarts == 2, $sformatf("transmit reset in mission: state %0d restarts %0d", state, restarts));
  check(tx_mission && rx_mission, "mission mode did not return after the transmit reset");

  // STOP from mission returns to idle and training frames
  write_reg(REG_CTRL, 32'h4);
  wait_dut_state(SUP_IDLE, 4000);
  tx_cycles(12 * 4);
  check(!tx_mission && !rx_mission, "mission outputs after STOP");
  u_partner.restart();
  wait_partner_lock(20000);

  // training timer with the climber running
  write_reg(REG_TRAIN_TIMER, 32'd1);
  write_reg(REG_CTRL, 32'h11);
  wait_dut_state(SUP_TRAIN, 4000);
  begin
    longint start;
    start = cycle;
    do begin
      rx_cycles(2400);
      dut_state(state, cause, restarts, locked);
    end while (restarts == 0 && cycle - start < 12 * 16384 + 4000);
  end
  check(restarts == 1 && cause == CAUSE_TIMER, $sformatf("training timer: cause %0d restarts %0d", cause, restarts));
  u_apb.read(REG_CNT_HSHAKE, data);
  check(data[15:0] > 0, "no handshakes counted while the climber ran");
  write_reg(REG_CTRL, 32'h4);
  wait_dut_state(SUP_IDLE, 40000);
endtask

// RESTARTS INSIDE A HANDSHAKE

// Waits until our transmitted request field matches a mask, polling TX_FIELDS.
task automatic wait_tx_request(input logic [15:0] mask, input int timeout_cycles, output logic [15:0] field);
  logic [31:0] data;
  longint      start;
  start = cycle;
  forever begin
    u_apb.read(REG_TX_FIELDS, data);
    field = data[15:0];
    if ((field & mask) != 16'h0) break;
    if (cycle - start > timeout_cycles) begin
      check(0, $sformatf("request %h never sent", mask));
      break;
    end
  end
endtask

// Waits for the partner to receive a request level that has every bit of the
// mask set, and then hold. Returns that level and the partner's coefficients
// at the hold.
task automatic wait_partner_sees(input logic [15:0] mask, input int timeout_frames, output logic [15:0] level,
                                 output logic [27:0] coefficients);
  bit seen;
  seen = 0;
  level = 16'h0;
  coefficients = partner_coef;
  for (int frames = 0; frames < timeout_frames; frames++) begin
    u_partner.wait_good_frames(1);
    if ((u_partner.rx_req & mask) == mask && u_partner.rx_req != 16'h0) begin
      seen = 1;
      level = u_partner.rx_req;
    end else if (seen && u_partner.rx_req == 16'h0) begin
      coefficients = partner_coef;
      return;
    end
  end
  check(0, $sformatf("partner never saw a request with %h followed by hold", mask));
endtask

task automatic test_restart_in_handshake();
  logic [15:0] field;
  logic [15:0] level;
  logic [27:0] seen;
  logic [31:0] data;
  int          state;
  int          cause;
  int          restarts;
  bit          locked;
  link_up();

  // a preset request aborted by START one to three slots after it goes out
  for (int slots = 1; slots <= 3; slots++) begin
    write_reg(REG_IRQ_STATUS, 32'hFF);
    u_apb.write(REG_SW_REQ, (32'd1 << 31) | 32'd1 << 4 | 32'(CMD_PRESET << 2));
    wait_tx_request(16'h0100, 4000, field);
    rx_cycles(12 * slots);
    u_partner.causality_exempt = 1;
    write_reg(REG_CTRL, 32'h11);                               // START, CLIMB_EN
    rx_cycles(4);
    u_apb.read(REG_SW_RESULT, data);
    check(data[8] == 1'b0 && data[2:0] == RES_FAILED, $sformatf("slot %0d: SW_RESULT %h after START", slots, data));
    u_apb.expect_read(REG_IRQ_STATUS, 32'h10, 32'h10);
    wait_partner_sees(16'h0100, 400, level, seen);             // the climber's preset 0
    check(level == 16'h0100 && seen == preset_bus(0),
          $sformatf("slot %0d: partner %h after the climber's first preset %h", slots, seen, level));
    u_partner.causality_exempt = 0;
    write_reg(REG_CTRL, 32'h4);
    wait_dut_state(SUP_IDLE, 40000);
  end

  // a software RESTART while the blind preset is on the line
  write_reg(REG_CTRL, 32'h11);
  wait_dut_state(SUP_TRAIN, 4000);
  u_partner.wait_good_frames(20);
  u_partner.go_silent();
  begin
    longint start;
    start = cycle;
    do begin
      rx_cycles(12);
      dut_state(state, cause, restarts, locked);
    end while (restarts == 0 && cycle - start < 20000);
  end
  check(cause == CAUSE_LOCK_LOSS || cause == CAUSE_NO_LOCK, $sformatf("silence gave cause %0d", cause));
  u_partner.resume();
  wait_tx_request(16'h0100, 20000, field);
  u_partner.causality_exempt = 1;
  write_reg(REG_CTRL, 32'h12);                                 // RESTART, CLIMB_EN
  dut_state(state, cause, restarts, locked);
  check(cause == CAUSE_SOFTWARE, $sformatf("restart in blind: cause %0d", cause));
  // the preset measured when lock was lost is marked and skipped, so any index may come first
  wait_partner_sees(16'h0100, 400, level, seen);
  check(seen == preset_bus(level[REQ_PIDX_LSB +: 2]),
        $sformatf("partner %h after the climber's preset %h following the blind pass", seen, level));
  u_partner.causality_exempt = 0;
  write_reg(REG_CTRL, 32'h4);
  wait_dut_state(SUP_IDLE, 40000);

  // a RESTART while a tap step of the climber is out, the partner answering late
  u_partner.sts_delay = 1;
  write_reg(REG_EYE_CFG, 32'h0008_000A);                       // settle 8, n 10
  write_reg(REG_CTRL, 32'h11);
  wait_tx_request(16'h00FF, 400000, field);
  begin
    logic [27:0] earlier;
    int          tap;
    tap = 0;
    for (int t = 0; t < 4; t++) if (field[2*t +: 2] != 2'b00) tap = t;
    earlier = partner_coef;
    u_partner.causality_exempt = 1;
    write_reg(REG_CTRL, 32'h12);
    u_partner.wait_good_frames(40);
    u_partner.causality_exempt = 0;
    check(tap_value(partner_coef, tap) - tap_value(earlier, tap) <= 1 &&
          tap_value(earlier, tap) - tap_value(partner_coef, tap) <= 1,
          $sformatf("tap %0d moved from %0d to %0d over a restart", tap, tap_value(earlier, tap), tap_value(partner_coef, tap)));
  end
  write_reg(REG_CTRL, 32'h4);
  wait_dut_state(SUP_IDLE, 400000);
  u_partner.sts_delay = 0;
endtask

// RANDOM STRESS OF THE RESPONDER

// The partner sends a new random request field in every frame and corrupts
// some frames. A reference responder takes the frames that left with a good
// CRC, in order, and every status in our frames and every driver value must
// be one of its recent states.
task automatic test_hs_stress();
  logic [15:0] shadow_sts [$];
  logic [27:0] shadow_coef [$];
  int          frames;
  int          bad_run;
  int          rounds;
  bit          running;
  int unsigned state;
  frames = 600;
  void'($value$plusargs("FRAMES=%d", frames));
  link_up();
  state = $urandom;

  // both responders start from hold with invalid coefficients
  u_shadow.resp_last_known = 1;
  u_shadow.resp_last_req = 16'h0000;
  u_shadow.pc_valid = 0;
  shadow_sts.push_back(16'h0000);
  shadow_coef.push_back(drv_bus);
  bad_run = 0;
  running = 1;
  rounds = 0;

  fork
    // the reference takes every frame that leaves with a good CRC
    while (running) begin
      @(u_partner.tx_trailer_ev);
      if (!u_partner.tx_trailer_bad) begin
        u_shadow.respond(u_partner.tx_trailer_req);
        shadow_sts.push_back({8'h0, u_shadow.p_sts[3], u_shadow.p_sts[2], u_shadow.p_sts[1], u_shadow.p_sts[0]});
        if (u_shadow.pc_valid)
          shadow_coef.push_back({u_shadow.pc[3], u_shadow.pc[2], u_shadow.pc[1], u_shadow.pc[0]});
        while (shadow_sts.size() > 5) void'(shadow_sts.pop_front());
        while (shadow_coef.size() > 5) void'(shadow_coef.pop_front());
      end
    end

    // the partner's fields, set after each trailer for the next frame
    begin
      for (int frame = 0; frame < frames; frame++) begin
        logic [15:0] field;
        @(u_partner.tx_trailer_ev);
        state = state * 1664525 + 1013904223;
        field = 16'h0000;
        if (frame % 40 >= 36) begin
          field = 16'h0000;                                     // quiet frames
        end else if (state[31:27] < 2) begin
          field[REQ_PRESET_BIT] = 1'b1;
          field[REQ_PIDX_LSB +: 2] = state[9:8];
        end else begin
          for (int t = 0; t < 4; t++) begin
            logic [2:0] pick;
            pick = state[3*t + 12 +: 3];
            field[2*t +: 2] = (pick < 3) ? REQ_HOLD : (pick < 5) ? REQ_INC : (pick < 7) ? REQ_DEC : REQ_RSVD;
          end
          if (state[26:24] == 0) field[15:11] = state[5:1];
        end
        u_partner.tx_req = field;
        if (state[23:20] < 2 && bad_run < 2) begin
          u_partner.corrupt_next = 1;
          bad_run++;
        end else begin
          bad_run = 0;
        end
      end
      u_partner.tx_req = 16'h0000;
      u_partner.wait_tx_frames(6);
      running = 0;
    end

    // our statuses against the reference
    while (running) begin
      logic [15:0] received;
      bit          found;
      @(u_partner.rx_good_ev);
      received = u_partner.rx_sts;
      found = 0;
      foreach (shadow_sts[i]) if (shadow_sts[i][7:0] == received[7:0]) found = 1;
      if (!found) check(0, $sformatf("our status %h is not a recent reference status", received[7:0]));
    end

    // our driver against the reference
    while (running) begin
      @(posedge tx_clk);
      if (drv_load) begin
        bit found;
        found = 0;
        foreach (shadow_coef[i]) if (shadow_coef[i] == drv_bus) found = 1;
        if (!found) check(0, $sformatf("driver %h is not a recent reference value", drv_bus));
      end
    end

    // our software requests meanwhile
    while (running) begin
      int          result;
      int          command;
      int unsigned applied;
      int          tap;
      command = (rounds % 7 == 0) ? CMD_PRESET : 1 + rounds % 2;
      tap = (rounds / 2) % 4;
      applied = u_partner.resp_applied;
      sw_request(command, tap, rounds % 4, result);
      if (running) begin
        check(result != RES_FAILED && result != RES_REFUSED, $sformatf("software request %0d gave %0d", rounds, result));
        check((u_partner.resp_applied - applied == 1) == (result == RES_UPDATED),
              $sformatf("software request %0d: result %0d, partner applied %0d", rounds, result, u_partner.resp_applied - applied));
      end
      rounds++;
    end
  join

  expect_local({u_shadow.pc[3], u_shadow.pc[2], u_shadow.pc[1], u_shadow.pc[0]}, u_shadow.pc_valid, 8'h00);
  if (u_shadow.pc_valid)
    check(drv_bus == {u_shadow.pc[3], u_shadow.pc[2], u_shadow.pc[1], u_shadow.pc[0]},
          $sformatf("driver %h at the end of the stress", drv_bus));
  $display("stress: %0d frames, %0d corrupted, %0d software requests, %0d reference edges",
           frames, u_partner.tx_corrupted, rounds, u_shadow.resp_edges);
endtask

// REFERENCE RESPONDER

// The reference responder starts as link_up leaves ours: last request hold,
// coefficients not valid.
function automatic void reference_start();
  u_shadow.load_defaults();
  u_shadow.resp_last_known = 1;
  u_shadow.resp_last_req = 16'h0000;
  u_shadow.pc_valid = 0;
endfunction

function automatic logic [7:0] reference_statuses();
  return {u_shadow.p_sts[3], u_shadow.p_sts[2], u_shadow.p_sts[1], u_shadow.p_sts[0]};
endfunction

function automatic logic [27:0] reference_set();
  return {u_shadow.pc[3], u_shadow.pc[2], u_shadow.pc[1], u_shadow.pc[0]};
endfunction

task automatic reference_field(input logic [15:0] request);
  u_shadow.respond(request);
  case_field(request, reference_statuses(), u_shadow.pc_valid, reference_set());
endtask

// Status field of a trailer word on the serializer port, or -1 for any other
// word. A trailer has its last 48 symbols in PAM2 and a matching CRC.
function automatic int trailer_status(logic [223:0] word);
  logic [15:0] request;
  logic [15:0] status;
  logic [15:0] crc;
  for (int l = TRAILER_LANE; l < LANES; l++) if (word[2*l]) return -1;
  for (int i = 0; i < 16; i++) begin
    request[15-i] = word[2*(TRAILER_LANE + i) + 1];
    status[15-i] = word[2*(TRAILER_LANE + 16 + i) + 1];
    crc[15-i] = word[2*(TRAILER_LANE + 32 + i) + 1];
  end
  return (crc == u_partner.crc16({request, status})) ? int'(status) : -1;
endfunction

// REFUSAL IN FLIGHT AT A DRIVER LOAD

// Each round serves preset 3 (sum 48), refuses one frame of c(-1) decrement
// with minimum at the sum limit, and then takes c(-2) from 2 to 1. The clock
// offset moves our frames across the partner's by one cycle in 5,000, so over
// the rounds the trailer that carries the minimum meets the driver load of
// the next set.
task automatic test_refusal_at_load();
  logic [15:0] round [12] = '{16'h0000, 16'h0000, 16'h0700, 16'h0700, 16'h0700, 16'h0000, 16'h0000,
                              16'h0000, 16'h0008, 16'h0002, 16'h0002, 16'h0002};
  logic [27:0] preset_set;
  logic [27:0] stepped_set;
  logic [7:0]  sent_statuses [$];      // reference statuses, one for each field sent
  int          matched;
  int          rounds;
  int          meetings;
  int          minimum_seen;
  bit          running;
  rounds = 440;
  void'($value$plusargs("ROUNDS=%d", rounds));
  preset_set = preset_bus(3);
  stepped_set = step_bus(preset_set, TAP_CM2, -1);
  link_up();
  reference_start();
  sent_statuses.push_back(8'h00);
  matched = 0;
  meetings = 0;
  minimum_seen = 0;
  running = 1;
  drv_allowed.delete();
  drv_allowed.push_back(drv_bus);
  drv_allowed.push_back(preset_set);
  drv_allowed.push_back(stepped_set);
  drv_check_on = 1;

  fork
    // the partner's fields, set after each trailer for the next frame
    begin
      for (int r = 0; r < rounds; r++) begin
        for (int i = 0; i < 12; i++) begin
          @(u_partner.tx_trailer_ev);
          u_partner.tx_req = round[i];
          if (r > 0 && i == 1)
            check(drv_bus == stepped_set, $sformatf("round %0d: driver %h after the c(-2) step", r, drv_bus));
          if (i == 8)
            check(drv_bus == preset_set, $sformatf("round %0d: driver %h after preset 3", r, drv_bus));
        end
      end
      @(u_partner.tx_trailer_ev);
      u_partner.tx_req = 16'h0000;
      u_partner.wait_tx_frames(6);
      running = 0;
    end

    // the reference takes every field as it leaves
    while (running) begin
      @(u_partner.tx_trailer_ev);
      if (!u_partner.tx_trailer_bad) begin
        u_shadow.respond(u_partner.tx_trailer_req);
        sent_statuses.push_back(reference_statuses());
      end
    end

    // Our statuses follow the reference in order. Each is that of one of the
    // last four fields sent, because the reply is in our first or second
    // frame after receipt.
    while (running) begin
      logic [7:0] received;
      int         first;
      bit         found;
      @(u_partner.rx_good_ev);
      received = u_partner.rx_sts[7:0];
      first = sent_statuses.size() - 4;
      if (first < matched) first = matched;
      found = 0;
      for (int j = first; j < sent_statuses.size() && !found; j++) begin
        if (sent_statuses[j] == received) begin
          matched = j;
          found = 1;
        end
      end
      check(found, $sformatf("our status %h is not the reference status of a recent field", received));
      if (received[2*TAP_CM1 +: 2] == STS_MINIMUM) minimum_seen++;
    end

    // a driver load in the cycle of the trailer that carries the minimum
    while (running) begin
      int status;
      @(posedge tx_clk);
      status = trailer_status(ser_tx_sym);
      if (tx_rst_n && drv_load && status >= 0 && status[2*TAP_CM1 +: 2] == STS_MINIMUM) meetings++;
    end
  join
  drv_check_on = 0;

  expect_local(stepped_set, 1, 8'h00);
  check(drv_bus == stepped_set, $sformatf("driver %h at the end", drv_bus));
  check(meetings > 0, "no trailer with the minimum met a driver load");
  $display("refusal at load: %0d rounds, minimum received %0d times, %0d times in the cycle of a driver load",
           rounds, minimum_seen, meetings);
endtask

// LIMIT LOWERED WHILE A STEP CROSSES

// With SUM_LIMIT 60 the set (0, 8, 40, 5) takes c(+1) to 6, sum 54, and
// SUM_LIMIT 53 is written with its access phase a swept number of receive
// cycles after the last trailer word of that frame is sampled at afe_dec.
// From 8 cycles on the write comes after the responder's reply, and the step
// stands while the set crosses to the driver. An earlier write may reach the
// responder first, which then refuses the step with maximum, and a write is
// never first where an earlier one was not. After a step taken, a raising
// step is refused at the lowered sum and a lowering one is taken.
task automatic test_limit_lowered_in_flight();
  int first_delay;
  int last_refused;
  first_delay = 0;
  void'($value$plusargs("FIRST_DELAY=%d", first_delay));
  last_refused = first_delay - 1;
  link_up();
  reference_start();
  drv_allowed.delete();
  drv_allowed.push_back(drv_bus);
  drv_check_on = 1;
  write_reg(REG_SUM_LIMIT, 32'd60);
  u_shadow.sum_max = 60;

  reference_field(16'h0100);
  reference_field(16'h0000);
  repeat (8) begin
    reference_field(16'h0004);
    reference_field(16'h0000);
  end
  repeat (5) begin
    reference_field(16'h0040);
    reference_field(16'h0000);
  end
  check(reference_set() == coef_bus(0, 8, 40, 5), $sformatf("reference set %h before the sweep", reference_set()));

  for (int delay = first_delay; delay <= 31; delay++) begin
    realtime     sent;
    logic [15:0] second;
    logic [15:0] third;
    bit          refused;
    drv_allowed.push_back(step_bus(reference_set(), TAP_CP1, 1));
    fork
      u_partner.send_field(16'h0040, sent);
      begin
        do @(u_partner.tx_frame_done_ev);
        while (u_partner.tx_trailer_req != 16'h0040 || u_partner.tx_trailer_bad);
        rx_cycles(delay);
        write_reg(REG_SUM_LIMIT, 32'd53);
      end
    join
    u_partner.wait_frames_after(sent + (AFE_LATENCY + 1) * RX_PERIOD + tx_period, 2, second);
    u_partner.wait_good_frames(1);
    third = u_partner.rx_sts;

    // the reference takes the step with the limit the responder used
    refused = second[2*TAP_CP1 +: 2] == STS_MAXIMUM;
    if (refused) u_shadow.sum_max = 53;
    u_shadow.respond(16'h0040);
    u_shadow.sum_max = 53;
    check(second[7:0] == reference_statuses() && third[7:0] == reference_statuses(),
          $sformatf("delay %0d: status %h then %h, expected %h", delay, second[7:0], third[7:0], reference_statuses()));
    check(drv_bus == reference_set(), $sformatf("delay %0d: driver %h, expected %h", delay, drv_bus, reference_set()));
    expect_local(reference_set(), 1, reference_statuses());
    if (refused) begin
      check(delay < 8 && last_refused == delay - 1,
            $sformatf("step refused with the write %0d cycles after receipt, the last refusal at %0d", delay, last_refused));
      last_refused = delay;
    end

    reference_field(16'h0000);
    if (!refused) begin
      reference_field(16'h0040);
      reference_field(16'h0000);
      reference_field(16'h0080);
      reference_field(16'h0000);
    end
    write_reg(REG_SUM_LIMIT, 32'd60);
    u_shadow.sum_max = 60;
  end
  drv_check_on = 0;
  $display("limit lowered in flight: the step refused for writes up to %0d cycles after receipt", last_refused);
endtask

// RANDOM START STATE

task automatic test_random_start();
  int result;
  link_up();
  partner_handshake(CMD_PRESET, 0, 3, RES_UPDATED, preset_bus(3));
  sw_request(CMD_PRESET, 0, 2, result);
  check(result == RES_UPDATED && partner_coef == preset_bus(2), $sformatf("software preset gave %0d", result));
  write_reg(REG_CTRL, 32'h1);
  fork partner_finish(1, 0, 16); join_none
  expect_mission("random start");
endtask

task automatic run_test(input string name);
  case (name)
    "hs_case":        test_hs_case();
    "offset_sweep":   test_offset_sweep();
    "crc_handshake":  test_crc_handshake();
    "silent_partner": test_silent_partner();
    "ppm_traffic":    test_ppm_traffic();
    "rx_reset_sweep": test_rx_reset_sweep();
    "tx_reset_sweep": test_tx_reset_sweep();
    "reply_latency":  test_reply_latency();
    "handover":       test_handover();
    "retrain":        test_retrain();
    "random_start":   test_random_start();
    "restart_causes": test_restart_causes();
    "hs_stress":      test_hs_stress();
    "restart_in_handshake": test_restart_in_handshake();
    "refusal_at_load": test_refusal_at_load();
    "limit_lowered_in_flight": test_limit_lowered_in_flight();
    default:          check(0, $sformatf("unknown test %s", name));
  endcase
endtask
