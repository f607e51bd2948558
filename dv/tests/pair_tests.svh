// CYCLE LIMITS

function automatic longint pair_cycles(string name);
  case (name)
    "pair_train":    return 4000000;
    "pair_fallback": return 200000;
    "pair_deadlock": return 200000;
    default:         return 0;
  endcase
endfunction

// Offsets of the fallback registers, from the register table of the
// specification.
localparam logic [11:0] FALLBACK_CFG_OFFSET    = 12'h03C;
localparam logic [11:0] RECOVERY_PRESET_OFFSET = 12'h054;
localparam logic [11:0] CNT_FALLBACK_OFFSET    = 12'h0EC;
localparam logic [31:0] RECOVERY_PRESET_RESET  = 32'h7C1E_7402;
localparam int          FALLBACK_SLOTS_RESET   = 1024;

// STATUS POLLING

longint mission_at [2] = '{-1, -1};
int     polled_restarts [2] = '{0, 0};
int     polled_state [2] = '{0, 0};
bit     pair_poll = 0;

initial forever begin
  logic [31:0] status;
  cycles(24);
  if (!pair_poll) continue;
  for (int side = 0; side < 2; side++) begin
    read_side(side, REG_STATUS, status);
    if (int'(status[23:16]) != polled_restarts[side] || int'(status[2:0]) != polled_state[side])
      $display("cycle %0d: side %s state %0d, restarts %0d, cause %0d, lock %0d", cycle, side ? "B" : "A",
               status[2:0], status[23:16], status[6:4], status[8]);
    polled_restarts[side] = int'(status[23:16]);
    polled_state[side] = int'(status[2:0]);
    if (status[2:0] == SUP_MISSION && mission_at[side] < 0) mission_at[side] = cycle;
  end
end

task automatic wait_both_mission(input longint timeout_cycles, output bit reached);
  longint start;
  start = cycle;
  reached = 0;
  while (cycle - start < timeout_cycles) begin
    if (mission_at[0] >= 0 && mission_at[1] >= 0) begin
      reached = 1;
      return;
    end
    cycles(24);
  end
endtask

task automatic start_both(input logic [31:0] ctrl, output longint started);
  fork
    write_side(0, REG_CTRL, ctrl);
    write_side(1, REG_CTRL, ctrl);
  join
  started = cycle;
  pair_poll = 1;
endtask

// Both sides in mission for a while, each driver holding its own
// responder's coefficients.
task automatic check_settled(input string what);
  logic [31:0] status;
  logic [31:0] local_coef;
  logic [27:0] driver;
  cycles(12 * 100);
  for (int side = 0; side < 2; side++) begin
    read_side(side, REG_STATUS, status);
    check(status[2:0] == SUP_MISSION, $sformatf("%s: side %s left mission, state %0d", what, side ? "B" : "A",
                                                status[2:0]));
    read_side(side, REG_LOCAL_COEF, local_coef);
    driver = side ? coef_b : coef_a;
    for (int t = 0; t < 4; t++)
      check(int'($signed(local_coef[8*t +: 7])) == tap_of(driver, t),
            $sformatf("%s: side %s tap %0d driver %0d, LOCAL_COEF %0d", what, side ? "B" : "A", t, tap_of(driver, t),
                      $signed(local_coef[8*t +: 7])));
  end
  check(rx_mission_a && rx_mission_b, "rx_mission low in mission");
endtask

// TRAINING BOTH WAYS

// Grid optimum of the channel from the model's grid file, -1 when absent.
function automatic int grid_height(string path, string channel);
  int    fd;
  string line;
  string name;
  int    height;
  fd = $fopen(path, "r");
  if (fd == 0) return -1;
  while ($fgets(line, fd)) begin
    if (line.len() == 0 || line.getc(0) == "#") continue;
    if ($sscanf(line, "%s %d", name, height) == 2 && name == channel) begin
      $fclose(fd);
      return height;
    end
  end
  $fclose(fd);
  return -1;
endfunction

// Both sides climb at once over the same generated channel, each tuning
// the other's driver. The measured final height may read up to 2 codes
// below the model's height at the same setting, so it is held to 90% of
// the grid optimum less 2 codes.
task automatic test_pair_train();
  longint      started;
  bit          reached;
  logic [31:0] result;
  logic [31:0] counts;
  logic [31:0] status;
  string       grid_path;
  int          optimum;

  #1;
  optimum = -1;
  if ($value$plusargs("GRID=%s", grid_path)) optimum = grid_height(grid_path, u_afe_ab.channel_name);
  check(optimum > 0, $sformatf("no grid optimum for channel %s (+GRID)", u_afe_ab.channel_name));
  power_on();
  start_both(32'h11, started);                 // START, CLIMB_EN
  wait_both_mission(3500000, reached);
  check(reached, $sformatf("mission not reached on both sides, A at %0d, B at %0d", mission_at[0], mission_at[1]));
  if (!reached) return;
  $display("mission: A %0d cycles, B %0d cycles after START", mission_at[0] - started, mission_at[1] - started);
  for (int side = 0; side < 2; side++) begin
    read_side(side, REG_HCL_RESULT, result);
    read_side(side, REG_HCL_COUNT, counts);
    read_side(side, REG_STATUS, status);
    $display("side %s: HCL_RESULT %08h, HCL_COUNT %08h, restarts %0d", side ? "B" : "A", result, counts,
             status[23:16]);
    check(result[3:2] == HCL_CONVERGED, $sformatf("side %s climber stopped for reason %0d", side ? "B" : "A",
                                                  result[3:2]));
    check(10 * (int'(result[15:8]) + 2) >= 9 * optimum, $sformatf("side %s final minimum height %0d, grid optimum %0d",
                                                                   side ? "B" : "A", result[15:8], optimum));
    check(counts[7:0] <= 80 && counts[23:8] <= 250, $sformatf("side %s used %0d windows and %0d handshakes",
                                                              side ? "B" : "A", counts[7:0], counts[23:8]));
    check(status[23:16] == 0, $sformatf("side %s restarted %0d times", side ? "B" : "A", status[23:16]));
  end
  check_settled("pair_train");
endtask

// SETTINGS THAT BREAK LOCK BOTH WAYS

// Both drivers leave transmit reset at preset 0, and the front end of each
// direction garbles every decision at that setting, so neither side can
// read the other's requests. With the fallback on, a responder must load
// its recovery preset and both sides must reach mission, without software,
// within three times the reset value of FALLBACK_SLOTS of the start. With it
// off (+FALLBACK_SLOTS=0) the start is a deadlock, and the test passes when
// neither side reaches mission within the same bound. +MAX_RESTARTS programs
// RESTART_CFG on both sides.
task automatic test_pair_blocked(input bit fallback_on);
  longint      started;
  longint      bound;
  bit          reached;
  logic [31:0] data;
  int          fallbacks [2];
  int          slots;
  int          max_restarts;

  #1;
  for (int t = 0; t < 4; t++) begin
    u_afe_ab.block_coef[t] = int'($signed(PRESET0_INIT[COEF_W*t +: COEF_W]));
    u_afe_ba.block_coef[t] = int'($signed(PRESET0_INIT[COEF_W*t +: COEF_W]));
  end
  u_afe_ab.block_on = 1;
  u_afe_ba.block_on = 1;
  slots = FALLBACK_SLOTS_RESET;
  void'($value$plusargs("FALLBACK_SLOTS=%d", slots));
  max_restarts = 8;
  void'($value$plusargs("MAX_RESTARTS=%d", max_restarts));
  power_on();

  for (int side = 0; side < 2; side++) begin
    read_side(side, FALLBACK_CFG_OFFSET, data);
    check(data == 32'(FALLBACK_SLOTS_RESET), $sformatf("side %s FALLBACK_CFG %08h after reset", side ? "B" : "A",
                                                       data));
    read_side(side, RECOVERY_PRESET_OFFSET, data);
    check(data == RECOVERY_PRESET_RESET, $sformatf("side %s RECOVERY_PRESET %08h after reset", side ? "B" : "A",
                                                   data));
    if (slots != FALLBACK_SLOTS_RESET) write_side(side, FALLBACK_CFG_OFFSET, 32'(slots));
    if (max_restarts != 8) write_side(side, REG_RESTART_CFG, 32'(max_restarts));
    write_side(side, CNT_FALLBACK_OFFSET, 0);
  end
  cycles(12 * 20);
  read_side(0, REG_STATUS, data);
  check(!data[8], "side A locked through the blocked setting");
  read_side(1, REG_STATUS, data);
  check(!data[8], "side B locked through the blocked setting");

  start_both(32'h01, started);                 // START, CLIMB_EN 0
  bound = 3 * 12 * FALLBACK_SLOTS_RESET;
  wait_both_mission(bound, reached);
  for (int side = 0; side < 2; side++) begin
    read_side(side, CNT_FALLBACK_OFFSET, data);
    fallbacks[side] = int'(data[15:0]);
    read_side(side, REG_STATUS, data);
    $display("side %s: state %0d, restarts %0d, cause %0d, CNT_FALLBACK %0d, mission at %0d", side ? "B" : "A",
             data[2:0], data[23:16], data[6:4], fallbacks[side], mission_at[side] < 0 ? -1 :
             mission_at[side] - started);
  end

  if (fallback_on) begin
    check(reached, $sformatf("both sides not in mission %0d cycles after START", bound));
    check(fallbacks[0] == 1 && fallbacks[1] == 1, $sformatf("CNT_FALLBACK %0d on A and %0d on B, expected 1 each",
                                                          fallbacks[0], fallbacks[1]));
    if (reached) check_settled("pair_fallback");
  end else begin
    check(mission_at[0] < 0 && mission_at[1] < 0, "a side reached mission with the fallback off, the start is no deadlock");
    check(fallbacks[0] == 0 && fallbacks[1] == 0, "fallback counted with FALLBACK_SLOTS 0");
    check(tap_of(coef_a, 2) == int'($signed(PRESET0_INIT[COEF_W*2 +: COEF_W])) && coef_a == coef_b,
          "a driver left the blocked setting with the fallback off");
  end
endtask

// TEST SELECTION

task automatic run_pair_test(input string name);
  case (name)
    "pair_train":    test_pair_train();
    "pair_fallback": test_pair_blocked(1);
    "pair_deadlock": test_pair_blocked(0);
    default:         check(0, $sformatf("unknown test %s", name));
  endcase
endtask
