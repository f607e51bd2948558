// CYCLE LIMITS

function automatic longint regs_cycles(string name);
  case (name)
    "reg_reset_values":  return 20000;
    "reg_access":        return 40000;
    "reg_meetings":      return 1000000;
    "reg_saturate":      return 2000000;
    "reg_reset_access":  return 40000;
    "bg_results":        return 3000000;
    "eye_start_at_auto": return 2000000;
    default:             return 0;
  endcase
endfunction

// REGISTER TABLE

typedef enum {RW, RO, W1C, RC} access_t;

typedef struct {
  string       name;
  logic [11:0] offset;
  access_t     access;
  logic [31:0] fields;        // bits that read back what was written
  logic [31:0] reset;
  logic [31:0] reset_known;   // bits whose reset value is given
  bit          bg;            // feature of the background monitor
} register_t;

register_t regs [$];

function automatic void add_reg(string name, logic [11:0] offset, access_t access, logic [31:0] fields,
                                logic [31:0] reset, logic [31:0] reset_known, bit bg = 0);
  register_t entry;
  entry.name = name;
  entry.offset = offset;
  entry.access = access;
  entry.fields = fields;
  entry.reset = reset;
  entry.reset_known = reset_known;
  entry.bg = bg;
  regs.push_back(entry);
endfunction

// Reset values of the specification table. Registers whose content depends
// on the state are listed with the bits that are known after a receive
// reset, before any training or eye window.
function automatic void build_table();
  logic [31:0] build_value;
  build_value = {8'd0, 4'd12, 4'd7, 8'd112, 6'd0, 1'(CM2_SEARCH), 1'(BG_MONITOR)};
  regs = {};
  add_reg("ID",          12'h000, RO,  32'h0,        32'h424C_5410, 32'hFFFF_FFFF);
  add_reg("BUILD",       12'h004, RO,  32'h0,        build_value,   32'hFFFF_FFFF);
  add_reg("CTRL",        12'h008, RW,  32'h0000_0078, 32'h0000_0010, 32'hFFFF_FFFF);
  add_reg("STATUS",      12'h00C, RO,  32'h0,        32'h0,         32'hFFFF_F28F);
  add_reg("IRQ_STATUS",  12'h010, W1C, 32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("IRQ_ENABLE",  12'h014, RW,  32'h0000_00FF, 32'h0,         32'hFFFF_FFFF);
  add_reg("RESTART_CFG", 12'h018, RW,  32'h0000_000F, 32'h0000_0008, 32'hFFFF_FFFF);
  add_reg("TRAIN_TIMER", 12'h020, RW,  32'h0000_FFFF, 32'h0000_0040, 32'hFFFF_FFFF);
  add_reg("LOCK_TIMER",  12'h024, RW,  32'h0000_FFFF, 32'h0000_0100, 32'hFFFF_FFFF);
  add_reg("REQ_TIMER",   12'h028, RW,  32'h000F_FFFF, 32'h0003_0020, 32'hFFFF_FFFF);
  add_reg("HOLD_CFG",    12'h02C, RW,  32'h00FF_FFFF, 32'h0010_0808, 32'hFFFF_FFFF);
  add_reg("DONE_TIMER",  12'h030, RW,  32'h0000_FFFF, 32'h0000_1000, 32'hFFFF_FFFF);
  add_reg("FAULT_TIMER", 12'h034, RW,  32'h0000_FFFF, 32'h0000_0010, 32'hFFFF_FFFF);
  add_reg("LOCK_CFG",    12'h038, RW,  32'h0000_00FF, 32'h0000_0043, 32'hFFFF_FFFF);
  add_reg("FALLBACK_CFG", 12'h03C, RW, 32'h0000_FFFF, 32'h0000_0400, 32'hFFFF_FFFF);
  add_reg("TAP_LIMIT0",  12'h040, RW,  32'h0000_7F7F, 32'h0000_0878, 32'hFFFF_FFFF);
  add_reg("TAP_LIMIT1",  12'h044, RW,  32'h0000_7F7F, 32'h0000_086C, 32'hFFFF_FFFF);
  add_reg("TAP_LIMIT2",  12'h048, RW,  32'h0000_7F7F, 32'h0000_3010, 32'hFFFF_FFFF);
  add_reg("TAP_LIMIT3",  12'h04C, RW,  32'h0000_7F7F, 32'h0000_086C, 32'hFFFF_FFFF);
  add_reg("SUM_LIMIT",   12'h050, RW,  32'h0000_01FF, 32'h0000_0030, 32'hFFFF_FFFF);
  add_reg("RECOVERY_PRESET", 12'h054, RW, 32'h7F7F_7F7F, 32'h7C1E_7402, 32'hFFFF_FFFF);
  add_reg("PRESET0",     12'h060, RW,  32'h7F7F_7F7F, 32'h0028_0000, 32'hFFFF_FFFF);
  add_reg("PRESET1",     12'h064, RW,  32'h7F7F_7F7F, 32'h0028_7A00, 32'hFFFF_FFFF);
  add_reg("PRESET2",     12'h068, RW,  32'h7F7F_7F7F, 32'h7E22_7600, 32'hFFFF_FFFF);
  add_reg("PRESET3",     12'h06C, RW,  32'h7F7F_7F7F, 32'h7C1E_7402, 32'hFFFF_FFFF);
  add_reg("LOCAL_COEF",  12'h070, RO,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("LOCAL_STS",   12'h074, RO,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("RX_FIELDS",   12'h078, RO,  32'h0,        32'h0,         32'h0);
  add_reg("TX_FIELDS",   12'h07C, RO,  32'h0,        32'h0,         32'h0);
  add_reg("SW_REQ",      12'h080, RW,  32'h0000_003F, 32'h0,         32'hFFFF_FFC0);
  add_reg("SW_RESULT",   12'h084, RO,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("EYE_CFG",     12'h090, RW,  32'h00FF_031F, 32'h0010_000A, 32'hFFFF_FFFF);
  add_reg("EYE_MASK",    12'h094, RW,  32'h0000_3FFF, 32'h0000_3FFF, 32'hFFFF_FFFF);
  add_reg("EYE_CMD",     12'h098, RW,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("EYE_HEIGHT",  12'h09C, RO,  32'h0,        32'h0,         32'h0);
  add_reg("EYE_CLOSED",  12'h0A0, RO,  32'h0,        32'h0,         32'hFC00_0000);
  add_reg("EYE_EDGE0",   12'h0A4, RO,  32'h0,        32'h0,         32'hFFFF_0000);
  add_reg("EYE_EDGE1",   12'h0A8, RO,  32'h0,        32'h0,         32'hFFFF_0000);
  add_reg("EYE_EDGE2",   12'h0AC, RO,  32'h0,        32'h0,         32'hFFFF_0000);
  add_reg("HCL_CFG",     12'h0B0, RW,  32'h0003_FFFF, 32'h0000_FA50, 32'hFFFF_FFFF);
  add_reg("HCL_RESULT",  12'h0B4, RO,  32'h0,        32'h0,         32'hFFFF_00F0);
  add_reg("HCL_OFFSET",  12'h0B8, RO,  32'h0,        32'h0,         32'hFF00_0000);
  add_reg("HCL_COUNT",   12'h0BC, RO,  32'h0,        32'h0,         32'hFF00_0000);
  add_reg("BG_CFG",      12'h0C0, RW,  32'hFFFF_007F, 32'h0400_0008, 32'hFFFF_FFFF, 1);
  add_reg("BG_HEIGHT",   12'h0C4, RO,  32'h0,        32'h0,         32'h0, 1);
  add_reg("CNT_HSHAKE",  12'h0D0, RC,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("CNT_WINDOW",  12'h0D4, RC,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("CNT_CRC",     12'h0D8, RC,  32'h0,        32'h0,         32'hFFFF_0000);
  add_reg("CNT_LOSS",    12'h0DC, RC,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("CNT_TIMEOUT", 12'h0E0, RC,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("CNT_RETRY",   12'h0E4, RC,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("CNT_RESTART", 12'h0E8, RC,  32'h0,        32'h0,         32'hFFFF_FFFF);
  add_reg("CNT_FALLBACK", 12'h0EC, RC, 32'h0,        32'h0,         32'hFFFF_FFFF);

  // a left-out background monitor reads 0 throughout
  if (BG_MONITOR == 0)
    foreach (regs[i])
      if (regs[i].bg) begin
        regs[i].fields = 32'h0;
        regs[i].reset = 32'h0;
        regs[i].reset_known = 32'hFFFF_FFFF;
      end
endfunction

function automatic register_t find_reg(string name);
  foreach (regs[i]) if (regs[i].name == name) return regs[i];
  $fatal(1, "no register %s in the table", name);
endfunction

function automatic bit is_mapped(logic [11:0] offset);
  foreach (regs[i]) if (regs[i].offset == {offset[11:2], 2'b00}) return 1;
  return 0;
endfunction

// APB HELPERS

task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                   output logic [31:0] read_data, output bit error);
  u_apb.transfer(write, address, data, read_data, error);
  #1;            // lets the bus probe record the access edge
endtask

// Starts an access so that its access phase ends at the given rx_clk edge
// (edge_count numbering). The access must not be late.
task automatic apb_at(input longint at_edge, input bit write, input logic [11:0] address,
                      input logic [31:0] data, output logic [31:0] read_data, output bit error);
  check(edge_count <= at_edge - 3, $sformatf("access at edge %0d scheduled too late (edge %0d)", at_edge,
                                             edge_count));
  while (edge_count < at_edge - 3) begin
    @(posedge rx_clk);
    #1;
  end
  apb(write, address, data, read_data, error);
  if (write) check(write_edge[{address[11:2], 2'b00}] == at_edge, $sformatf("write 0x%03h at edge %0d, wanted %0d",
                                                   address, write_edge[{address[11:2], 2'b00}], at_edge));
  else check(read_edge[{address[11:2], 2'b00}] == at_edge, $sformatf("read 0x%03h at edge %0d, wanted %0d",
                                                  address, read_edge[{address[11:2], 2'b00}], at_edge));
endtask

// Two writes with access phases at edge at_edge and gap edges later, driven
// on the pins while the bus model is held off. The bus model cannot place a
// back-to-back pair (gap 2), whose second setup phase is the cycle right
// after the first access phase.
task automatic apb_write_pair(input longint at_edge, input int gap, input logic [11:0] first_address,
                              input logic [31:0] first_data, input logic [11:0] second_address,
                              input logic [31:0] second_data, output bit first_error, output bit second_error);
  longint      second_edge;
  logic [11:0] address;
  first_error = 1'b1;
  second_error = 1'b1;
  second_edge = at_edge + gap;
  u_apb.bus.get(1);
  if (gap < 2 || edge_count > at_edge - 3) begin
    check(0, $sformatf("write pair at edge %0d and %0d edges later cannot be placed (edge %0d)", at_edge, gap,
                       edge_count));
    u_apb.bus.put(1);
    return;
  end
  while (edge_count < at_edge - 3) sync_edge();
  for (longint e = at_edge - 2; e <= second_edge; e++) begin
    @(posedge rx_clk);
    if (e == at_edge || e == second_edge) begin
      check(pready === 1'b1 && !$isunknown(pslverr), $sformatf("PREADY %b, PSLVERR %b in the access phase at edge %0d",
                                                               pready, pslverr, e));
      if (e == at_edge) first_error = pslverr;
      else second_error = pslverr;
    end
    if (e == at_edge - 2 || e == second_edge - 2) begin
      u_apb.psel <= 1'b1;
      u_apb.penable <= 1'b0;
      u_apb.pwrite <= 1'b1;
      u_apb.paddr <= (e == at_edge - 2) ? first_address : second_address;
      u_apb.pwdata <= (e == at_edge - 2) ? first_data : second_data;
    end else if (e == at_edge - 1 || e == second_edge - 1) begin
      u_apb.penable <= 1'b1;
    end else if (e == at_edge || e == second_edge) begin
      u_apb.psel <= 1'b0;
      u_apb.penable <= 1'b0;
    end

    // each write checked at its own edge, so that both may go to one register
    if (e == at_edge || e == second_edge) begin
      #1;
      address = (e == at_edge) ? first_address : second_address;
      check(write_edge[{address[11:2], 2'b00}] == e, $sformatf("write 0x%03h at edge %0d, wanted %0d", address,
                                                              write_edge[{address[11:2], 2'b00}], e));
    end
  end
  u_apb.bus.put(1);
  #1;
endtask

task automatic sync_edge();
  @(posedge rx_clk);
  #1;
endtask

task automatic snapshot(output logic [31:0] values [$]);
  logic [31:0] data;
  values = {};
  foreach (regs[i]) begin
    if (regs[i].access == RW) read_reg(regs[i].offset, data);
    else data = 32'h0;
    values.push_back(data);
  end
endtask

task automatic compare_snapshot(input logic [31:0] saved [$], input string what);
  logic [31:0] current [$];
  snapshot(current);
  foreach (regs[i])
    if (regs[i].access == RW)
      check(current[i] == saved[i], $sformatf("%s changed %s from 0x%08h to 0x%08h", what, regs[i].name, saved[i],
                                             current[i]));
endtask

task automatic check_reset_values(input string when);
  logic [31:0] data;
  foreach (regs[i]) begin
    read_reg(regs[i].offset, data);
    check((data & regs[i].reset_known) == (regs[i].reset & regs[i].reset_known),
          $sformatf("%s %s reads 0x%08h, expected 0x%08h under mask 0x%08h", when, regs[i].name, data,
                    regs[i].reset, regs[i].reset_known));
  end
endtask

// Power-up without a partner lock: CDR lock stays low, so AUTO cannot start
// training behind the test's back.
task automatic power_on_quiet();
  power_on();
  afe_cdr_lock = 1'b0;
  rx_cycles(8);
endtask

// RESET VALUES

task automatic test_reg_reset_values();
  logic [31:0] data;
  #1;
  build_table();
  partner_defaults();
  power_on_quiet();
  check_reset_values("after reset");

  read_reg(REG_BUILD, data);
  $display("BUILD 0x%08h: BG_MONITOR %0d, CM2_SEARCH %0d, lanes %0d, coefficient width %0d, frame words %0d", data,
           data[0], data[1], data[15:8], data[19:16], data[23:20]);
  check(data[0] == 1'(BG_MONITOR), $sformatf("BUILD reports BG_MONITOR %0d in a build with %0d", data[0], BG_MONITOR));
  check(data[1] == 1'(CM2_SEARCH), $sformatf("BUILD reports CM2_SEARCH %0d in a build with %0d", data[1], CM2_SEARCH));
  expect_reg(REG_ID, 32'h424C_5410, 32'hFFFF_FFFF, "ID");

  // the transmit side is out of reset, so transmit ready is 1
  read_reg(REG_STATUS, data);
  check(data[10], $sformatf("STATUS 0x%08h lacks transmit ready after reset", data));
endtask

// ACCESS

task automatic walk_field(input register_t entry);
  logic [31:0] pattern;
  logic [31:0] data;
  logic [31:0] keep;
  read_reg(entry.offset, keep);
  for (int b = 0; b < 32; b++) begin
    if (!entry.fields[b]) continue;
    pattern = 32'h1 << b;
    write_reg(entry.offset, pattern);
    read_reg(entry.offset, data);
    check(data == pattern, $sformatf("%s walking one bit %0d: read 0x%08h", entry.name, b, data));
    pattern = entry.fields & ~(32'h1 << b);
    write_reg(entry.offset, pattern | ~entry.fields);
    read_reg(entry.offset, data);
    check(data == pattern, $sformatf("%s walking zero bit %0d: read 0x%08h, expected 0x%08h", entry.name, b, data,
                                     pattern));
  end
  write_reg(entry.offset, 32'hFFFF_FFFF);
  read_reg(entry.offset, data);
  check(data == entry.fields, $sformatf("%s all ones: read 0x%08h, expected 0x%08h", entry.name, data, entry.fields));
  write_reg(entry.offset, keep);
endtask

task automatic test_reg_access();
  logic [31:0] data;
  logic [31:0] saved [$];
  logic [31:0] status_before;
  logic [11:0] unmapped [$];
  logic [11:0] offset;
  bit          error;
  #1;
  build_table();
  partner_defaults();
  power_on_quiet();

  // RW fields
  foreach (regs[i]) begin
    if (regs[i].access != RW || regs[i].bg || regs[i].fields == 0) continue;
    if (regs[i].name == "CTRL" || regs[i].name == "SW_REQ") continue;
    walk_field(regs[i]);
  end

  // CTRL modes, never START, RESTART or STOP; BG_EN only where built
  for (int b = 3; b <= 6; b++) begin
    logic [31:0] fields;
    fields = (BG_MONITOR != 0) ? 32'h78 : 32'h38;
    if (b == 6 && BG_MONITOR == 0) continue;
    write_reg(REG_CTRL, 32'h1 << b);
    read_reg(REG_CTRL, data);
    check((data & fields) == (32'h1 << b), $sformatf("CTRL walking one bit %0d: read 0x%08h", b, data));
    check((data & ~32'h78) == 0, $sformatf("CTRL unlisted or command bits read 0x%08h", data));
  end
  write_reg(REG_CTRL, 32'hFFFF_FF80 | 32'h38);
  read_reg(REG_CTRL, data);
  check((data & ~32'h40) == 32'h38, $sformatf("CTRL with unlisted bits written reads 0x%08h", data));
  write_reg(REG_CTRL, 32'h10);
  read_reg(REG_STATUS, data);
  check(data[2:0] == SUP_IDLE, $sformatf("supervisor left idle during the CTRL walk, STATUS 0x%08h", data));

  // SW_REQ fields without GO
  for (int b = 0; b < 6; b++) begin
    write_reg(REG_SW_REQ, 32'h1 << b);
    read_reg(REG_SW_REQ, data);
    check(data == (32'h1 << b), $sformatf("SW_REQ walking one bit %0d: read 0x%08h", b, data));
  end
  write_reg(REG_SW_REQ, 32'h7FFF_FFFF);
  read_reg(REG_SW_REQ, data);
  check(data == 32'h3F, $sformatf("SW_REQ all ones without GO reads 0x%08h", data));
  write_reg(REG_SW_REQ, 32'h0);

  // byte address bits [1:0] are ignored
  write_reg(REG_IRQ_ENABLE | 12'h3, 32'h0000_00A5);
  expect_reg(REG_IRQ_ENABLE, 32'h0000_00A5, 32'hFFFF_FFFF, "IRQ_ENABLE written at offset 0x017");
  expect_reg(REG_IRQ_ENABLE | 12'h1, 32'h0000_00A5, 32'hFFFF_FFFF, "IRQ_ENABLE read at offset 0x015");
  write_reg(REG_IRQ_ENABLE, 32'h0);

  // read-only registers refuse writes
  snapshot(saved);
  read_reg(REG_STATUS, status_before);
  foreach (regs[i]) begin
    logic [31:0] old;
    if (regs[i].access != RO || regs[i].bg) continue;
    read_reg(regs[i].offset, old);
    apb(1, regs[i].offset, ~old, data, error);
    check(error, $sformatf("write to read-only %s gave no PSLVERR", regs[i].name));
    read_reg(regs[i].offset, data);
    if (regs[i].name != "STATUS")
      check(data == old, $sformatf("write to read-only %s changed it from 0x%08h to 0x%08h", regs[i].name, old, data));
  end
  read_reg(REG_STATUS, data);
  check(data[2:0] == status_before[2:0], $sformatf("writes to read-only registers moved the supervisor to %0d",
                                                  data[2:0]));
  compare_snapshot(saved, "a write to a read-only register");

  // unmapped offsets
  unmapped = {12'h01C, 12'h058, 12'h05C, 12'h088, 12'h08C, 12'h0C8, 12'h0CC, 12'h0F0, 12'h0FC, 12'h100, 12'h200, 12'h400, 12'h800, 12'hFFC};
  for (int k = 0; k < 12; k++) unmapped.push_back(12'(($urandom_range(0, 1023)) << 2));
  snapshot(saved);
  foreach (unmapped[i]) begin
    offset = unmapped[i];
    if (is_mapped(offset)) continue;
    apb(1, offset, 32'hFFFF_FFFF, data, error);
    check(error, $sformatf("write to unmapped 0x%03h gave no PSLVERR", offset));
    apb(0, offset, 32'h0, data, error);
    check(error, $sformatf("read of unmapped 0x%03h gave no PSLVERR", offset));
    check(data == 32'h0, $sformatf("read of unmapped 0x%03h returned 0x%08h", offset, data));
  end
  compare_snapshot(saved, "a write to an unmapped offset");
  read_reg(REG_STATUS, data);
  check(data[2:0] == SUP_IDLE, $sformatf("writes to unmapped offsets moved the supervisor to %0d", data[2:0]));

  // counters and IRQ_STATUS take writes without error
  foreach (regs[i]) begin
    if (regs[i].access != RC && regs[i].access != W1C) continue;
    apb(1, regs[i].offset, 32'hFFFF_FFFF, data, error);
    check(!error, $sformatf("write to %s gave PSLVERR", regs[i].name));
  end

  // a left-out background monitor reads 0 and ignores writes quietly
  if (BG_MONITOR == 0) begin
    foreach (regs[i]) begin
      if (!regs[i].bg) continue;
      apb(1, regs[i].offset, 32'hFFFF_FFFF, data, error);
      check(!error, $sformatf("write to left-out %s gave PSLVERR", regs[i].name));
      apb(0, regs[i].offset, 32'h0, data, error);
      check(!error, $sformatf("read of left-out %s gave PSLVERR", regs[i].name));
      check(data == 32'h0, $sformatf("left-out %s reads 0x%08h", regs[i].name, data));
    end
  end else begin
    apb(1, REG_BG_HEIGHT, 32'hFFFF_FFFF, data, error);
    check(error, "write to read-only BG_HEIGHT gave no PSLVERR");
    walk_field(find_reg("BG_CFG"));
  end
endtask

// WHERE ACCESSES MEET

task automatic wait_state_not(input int state, input longint timeout_cycles);
  logic [31:0] status;
  longint      start;
  start = cycle;
  forever begin
    read_reg(REG_STATUS, status);
    if (status[2:0] != state) break;
    if (cycle - start > timeout_cycles) begin
      check(0, $sformatf("supervisor still in state %0d", state));
      break;
    end
    rx_cycles(12);
  end
endtask

task automatic wait_eye_idle(input longint timeout_cycles);
  logic [31:0] status;
  longint      start;
  start = cycle;
  forever begin
    read_reg(REG_STATUS, status);
    if (!status[13]) break;
    if (cycle - start > timeout_cycles) begin
      check(0, "eye monitor still busy");
      break;
    end
    rx_cycles(64);
  end
endtask

task automatic ctrl_meetings();
  logic [31:0] data;
  logic [31:0] status;
  bit          error;

  // START with STOP from idle
  write_reg(REG_CTRL, 32'h05);
  rx_cycles(48);
  read_reg(REG_STATUS, status);
  check(status[2:0] == SUP_IDLE && status[23:16] == 0,
        $sformatf("START with STOP left idle, STATUS 0x%08h", status));

  // RESTART with START while training
  write_reg(REG_CTRL, 32'h01);
  wait_state_not(SUP_IDLE, 2000);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CTRL, 32'h03);
  rx_cycles(48);
  read_reg(REG_STATUS, status);
  check(status[2:0] != SUP_IDLE && status[2:0] != SUP_FAILED && status[23:16] == 1 && status[6:4] == CAUSE_SOFTWARE,
        $sformatf("RESTART with START: STATUS 0x%08h, expected one software restart", status));
  expect_reg(REG_CNT_RESTART, 32'd1, 32'hFFFF_FFFF, "CNT_RESTART after RESTART with START");
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_RESTART], $sformatf("IRQ_STATUS 0x%02h lacks restart", data));

  // all three while training
  write_reg(REG_CTRL, 32'h07);
  rx_cycles(48);
  read_reg(REG_STATUS, status);
  check(status[2:0] == SUP_IDLE && status[23:16] == 1,
        $sformatf("START, RESTART and STOP: STATUS 0x%08h, expected idle without a restart", status));
  expect_reg(REG_CNT_RESTART, 32'd1, 32'hFFFF_FFFF, "CNT_RESTART after START, RESTART and STOP");

  // RESTART with STOP while training
  write_reg(REG_CTRL, 32'h01);
  wait_state_not(SUP_IDLE, 2000);
  read_reg(REG_STATUS, status);
  check(status[23:16] == 0, $sformatf("START did not clear the restart count, STATUS 0x%08h", status));
  write_reg(REG_CTRL, 32'h06);
  rx_cycles(48);
  read_reg(REG_STATUS, status);
  check(status[2:0] == SUP_IDLE && status[23:16] == 0,
        $sformatf("RESTART with STOP: STATUS 0x%08h, expected idle without a restart", status));
  expect_reg(REG_CNT_RESTART, 32'd1, 32'hFFFF_FFFF, "CNT_RESTART after RESTART with STOP");
endtask

task automatic refused_commands();
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] windows;
  logic [31:0] shakes;
  bit          error;
  longint      start;

  // GO and EYE_CMD START outside idle
  write_reg(REG_CTRL, 32'h01);
  wait_state_not(SUP_IDLE, 2000);
  write_reg(REG_SW_REQ, 32'h0000_0005);
  read_reg(REG_SW_RESULT, data);
  read_reg(REG_CNT_WINDOW, windows);
  apb(1, REG_SW_REQ, 32'h8000_0032, status, error);
  check(error, "GO while training gave no PSLVERR");
  expect_reg(REG_SW_REQ, 32'h0000_0005, 32'hFFFF_FFFF, "SW_REQ after a refused GO");
  expect_reg(REG_SW_RESULT, data, 32'hFFFF_FFFF, "SW_RESULT after a refused GO");
  apb(1, REG_EYE_CMD, 32'h1, status, error);
  check(error, "EYE_CMD START while training gave no PSLVERR");
  rx_cycles(8);
  read_reg(REG_STATUS, status);
  check(!status[13], $sformatf("eye monitor busy after a refused START, STATUS 0x%08h", status));
  write_reg(REG_CTRL, 32'h04);
  rx_cycles(24);
  expect_reg(REG_CNT_WINDOW, windows, 32'hFFFF_FFFF, "CNT_WINDOW after a refused EYE_CMD START");

  // GO while a software request is in flight
  write_reg(REG_IRQ_STATUS, 32'hFF);
  read_reg(REG_CNT_HSHAKE, shakes);
  write_reg(REG_SW_REQ, 32'h8000_000C);          // preset 0
  read_reg(REG_SW_RESULT, data);
  check(data[8], $sformatf("SW_RESULT 0x%08h not busy after GO", data));
  apb(1, REG_SW_REQ, 32'h8000_0036, status, error);
  check(error, "GO while busy gave no PSLVERR");
  expect_reg(REG_SW_REQ, 32'h0000_000C, 32'hFFFF_FFFF, "SW_REQ after GO while busy");
  start = cycle;
  forever begin
    read_reg(REG_SW_RESULT, data);
    if (!data[8]) break;
    if (cycle - start > 20000) break;
    rx_cycles(24);
  end
  check(data == 32'h1, $sformatf("SW_RESULT 0x%08h after the preset request, expected updated", data));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_SW_DONE], $sformatf("IRQ_STATUS 0x%02h lacks software request done", data));
  read_reg(REG_CNT_HSHAKE, data);
  check(data == shakes + 1, $sformatf("CNT_HSHAKE went from %0d to %0d for one accepted request", shakes, data));

  // EYE_CMD START while a window runs
  write_reg(REG_EYE_CMD, 32'h1);
  apb(1, REG_EYE_CMD, 32'h1, status, error);
  check(error, "EYE_CMD START while the eye monitor is busy gave no PSLVERR");
  read_reg(REG_STATUS, status);
  check(status[13], $sformatf("eye monitor not busy in a window, STATUS 0x%08h", status));
  wait_eye_idle(200000);
endtask

// Eye windows in idle time the hardware events. A window started by a write
// at edge w sets the eye-done bit at edge w + window_offset, and irq shows it
// two edges later.
longint window_offset = -1;

task automatic eye_window(input longint clear_delta, input logic [11:0] clear_address,
                          input logic [31:0] clear_data, input bit read_only, output bit rose,
                          output longint set_edge, output logic [31:0] later);
  logic [31:0] data;
  bit          error;
  longint      start_edge;
  longint      start;
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_WINDOW, 32'h0);
  rx_cycles(4);
  write_reg(REG_EYE_CMD, 32'h1);
  start_edge = write_edge[REG_EYE_CMD];
  if (window_offset > 0)
    apb_at(start_edge + window_offset + clear_delta, !read_only, clear_address, clear_data, later, error);
  start = cycle;
  while (irq_rise_edge <= start_edge && cycle - start < 60000) sync_edge();
  rose = irq_rise_edge > start_edge;
  set_edge = rose ? irq_rise_edge - 2 : -1;
  rx_cycles(16);
  wait_eye_idle(60000);
  if (!read_only) read_reg(clear_address, later);
endtask

task automatic window_meetings();
  logic [31:0] data;
  logic [31:0] value;
  longint      set_edge;
  longint      edge_at;
  bit          rose;
  bit          error;
  int          first_irq_read;
  int          first_count_read;
  int          count_shift;

  write_reg(REG_EYE_CFG, 32'h0000_000A);         // n = 10, no settle
  write_reg(REG_IRQ_ENABLE, 32'h20);

  // reference window
  eye_window(0, REG_IRQ_STATUS, 32'h0, 1, rose, set_edge, value);
  check(rose, "no irq for a software eye window");
  if (!rose) return;
  window_offset = set_edge - write_edge[REG_EYE_CMD];
  $display("eye done bit set %0d edges after the EYE_CMD write", window_offset);

  // irq is IRQ_STATUS & IRQ_ENABLE through one register
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_EYE_CMD, 32'h1);
  wait_eye_idle(60000);
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_EYE_DONE] && irq, $sformatf("IRQ_STATUS 0x%02h, irq %b after a window", data, irq));
  write_reg(REG_IRQ_ENABLE, 32'h00);
  edge_at = write_edge[REG_IRQ_ENABLE];
  rx_cycles(3);
  check(irq_fall_edge == edge_at + 2, $sformatf("irq fell %0d edges after IRQ_ENABLE cleared its bit, expected 2",
                                                irq_fall_edge - edge_at));
  write_reg(REG_IRQ_ENABLE, 32'h20);
  edge_at = write_edge[REG_IRQ_ENABLE];
  rx_cycles(3);
  check(irq_rise_edge == edge_at + 2, $sformatf("irq rose %0d edges after IRQ_ENABLE set its bit, expected 2",
                                                irq_rise_edge - edge_at));
  write_reg(REG_IRQ_STATUS, 32'hDF);
  rx_cycles(3);
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_EYE_DONE] && irq, $sformatf("writing 0 to the eye-done bit cleared it (0x%02h, irq %b)", data, irq));
  write_reg(REG_IRQ_STATUS, 32'h20);
  edge_at = write_edge[REG_IRQ_STATUS];
  rx_cycles(3);
  check(irq_fall_edge == edge_at + 2, $sformatf("irq fell %0d edges after the W1C write, expected 2",
                                                irq_fall_edge - edge_at));
  read_reg(REG_IRQ_STATUS, data);
  check(!data[IRQ_EYE_DONE] && !irq, $sformatf("eye-done bit not cleared (0x%02h, irq %b)", data, irq));

  // IRQ_STATUS cleared around the set; the event is never lost
  for (int delta = -2; delta <= 2; delta++) begin
    eye_window(delta, REG_IRQ_STATUS, 32'h20, 0, rose, set_edge, value);
    edge_at = write_edge[REG_IRQ_STATUS];
    $display("W1C at set %0d: irq %s, bit afterwards %0d", delta, rose ? "rose" : "silent", value[IRQ_EYE_DONE]);
    check(rose || value[IRQ_EYE_DONE], $sformatf("eye-done event lost to a W1C write %0d edges from the set", delta));
    if (rose) check(set_edge == edge_at - delta, $sformatf("window length changed: set at %0d, expected %0d", set_edge,
                                                           edge_at - delta));
    if (delta <= 0)
      check(value[IRQ_EYE_DONE], $sformatf("W1C %0d edges from the set left the bit 0", delta));
    else
      check(!value[IRQ_EYE_DONE], $sformatf("W1C %0d edges after the set left the bit 1", delta));
  end

  // Reads place the counter step against the bit set, both read the same way.
  first_irq_read = 99;
  for (int delta = 0; delta <= 2; delta++) begin
    eye_window(delta, REG_IRQ_STATUS, 32'h0, 1, rose, set_edge, value);
    if (value[IRQ_EYE_DONE] && first_irq_read == 99) first_irq_read = delta;
  end
  first_count_read = 99;
  for (int delta = -1; delta <= 3; delta++) begin
    eye_window(delta, REG_CNT_WINDOW, 32'h0, 1, rose, set_edge, value);
    if (value != 0 && first_count_read == 99) first_count_read = delta;
  end
  check(first_irq_read != 99 && first_count_read != 99, "window counter or eye-done bit never seen by a read");
  if (first_irq_read == 99 || first_count_read == 99) return;
  count_shift = first_count_read - first_irq_read;
  $display("CNT_WINDOW steps %0d edges from the eye-done set", count_shift);

  // CNT_WINDOW cleared around its step
  for (int delta = count_shift - 1; delta <= count_shift + 1; delta++) begin
    eye_window(delta, REG_CNT_WINDOW, 32'h0, 0, rose, set_edge, value);
    $display("CNT_WINDOW clear at step %0d: reads %0d", delta - count_shift, value);
    if (delta <= count_shift)
      check(value == 1, $sformatf("CNT_WINDOW cleared %0d edges from its step reads %0d, expected 1",
                                  delta - count_shift, value));
    else
      check(value == 0, $sformatf("CNT_WINDOW cleared after its step reads %0d", value));
  end
endtask

task automatic test_reg_meetings();
  #1;
  build_table();
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  ctrl_meetings();
  refused_commands();
  window_meetings();
endtask

// COUNTER SATURATION

// The partner corrupts seven frames in eight. LOSS_BAD at 15 keeps the lock,
// so every corrupted frame is a CRC error in lock.
bit corrupt_pattern = 0;

initial forever begin
  int frame;
  @(u_partner.tx_trailer_ev);
  frame++;
  u_partner.corrupt_all = corrupt_pattern && (frame % 8 != 0);
end

task automatic test_reg_saturate();
  logic [31:0] data;
  int unsigned corrupted;
  longint      start;
  #1;
  build_table();
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  write_reg(REG_LOCK_CFG, 32'h0000_00F3);
  u_partner.wait_good_frames(2);
  corrupt_pattern = 1;
  u_partner.wait_tx_frames(2);
  corrupted = u_partner.tx_corrupted;
  write_reg(REG_CNT_CRC, 32'h0);

  // count against the partner first
  u_partner.wait_tx_frames(800);
  read_reg(REG_CNT_CRC, data);
  check(data + 2 >= u_partner.tx_corrupted - corrupted && data <= u_partner.tx_corrupted - corrupted,
        $sformatf("CNT_CRC %0d after %0d corrupted frames", data, u_partner.tx_corrupted - corrupted));

  start = cycle;
  forever begin
    rx_cycles(20000);
    read_reg(REG_CNT_CRC, data);
    if (data >= 32'hFFF0 || cycle - start > 1200000) break;
  end
  u_partner.wait_tx_frames(40);
  read_reg(REG_CNT_CRC, data);
  check(data == 32'hFFFF, $sformatf("CNT_CRC reads 0x%08h after %0d corrupted frames", data,
                                    u_partner.tx_corrupted - corrupted));
  u_partner.wait_tx_frames(40);
  expect_reg(REG_CNT_CRC, 32'hFFFF, 32'hFFFF_FFFF, "CNT_CRC held at saturation");
  read_reg(REG_STATUS, data);
  check(data[8], "lock lost under the corruption pattern");
  corrupt_pattern = 0;
  u_partner.wait_tx_frames(2);
  write_reg(REG_CNT_CRC, 32'h1234);
  expect_reg(REG_CNT_CRC, 32'h0, 32'hFFFF_FFFF, "CNT_CRC after a write");
endtask

// RECEIVE RESET DURING ACCESSES

task automatic rx_reset_pulse(input int cycles);
  #($urandom_range(100, 900));
  rx_rst_n = 1'b0;
  rx_cycles(cycles);
  #($urandom_range(100, 1900));
  rx_rst_n = 1'b1;
endtask

task automatic wait_setup_phase();
  do sync_edge(); while (!(psel && !penable));
endtask

task automatic test_reg_reset_access();
  logic [31:0] data;
  bit          error;
  longint      released_at;
  #1;
  build_table();
  partner_defaults();
  power_on_quiet();
  pready_exact = 1;

  // a read held across the reset returns the reset value
  write_reg(REG_EYE_MASK, 32'h0000_00FF);
  write_reg(REG_HOLD_CFG, 32'h0020_1010);
  write_reg(REG_IRQ_ENABLE, 32'h0000_00FF);
  fork
    begin
      apb(0, REG_EYE_MASK, 32'h0, data, error);
      check(!error && data == 32'h0000_3FFF, $sformatf("read held across the reset: error %0d data 0x%08h", error,
                                                       data));
      check(read_edge[REG_EYE_MASK] - released_at == 3,
            $sformatf("held read completed %0d edges after rx_rst_n rose, expected 3",
                      read_edge[REG_EYE_MASK] - released_at));
    end
    begin
      wait_setup_phase();
      rx_reset_pulse(8);
      released_at = edge_count;
    end
  join
  check_reset_values("after a receive reset");
  check(irq === 1'b0, "irq high after the receive reset");

  // a write held across the reset takes effect once PREADY returns
  write_reg(REG_HOLD_CFG, 32'h0020_1010);
  fork
    begin
      apb(1, REG_LOCK_TIMER, 32'h0000_1234, data, error);
      check(!error, "write held across the reset gave PSLVERR");
    end
    begin
      wait_setup_phase();
      rx_reset_pulse(6);
    end
  join
  expect_reg(REG_LOCK_TIMER, 32'h0000_1234, 32'hFFFF_FFFF, "LOCK_TIMER written across the reset");
  expect_reg(REG_HOLD_CFG, 32'h0010_0808, 32'hFFFF_FFFF, "HOLD_CFG after the reset");

  // accesses from the first cycle after the release
  write_reg(REG_TRAIN_TIMER, 32'h0000_0099);
  rx_reset_pulse(5);
  released_at = edge_count;
  apb(0, REG_TRAIN_TIMER, 32'h0, data, error);
  check(!error && data == 32'h0000_0040, $sformatf("first read after the release: error %0d data 0x%08h", error, data));
  check(read_edge[REG_TRAIN_TIMER] - released_at == 3,
        $sformatf("first read after the release completed %0d edges after rx_rst_n rose, expected 3",
                  read_edge[REG_TRAIN_TIMER] - released_at));
  rx_reset_pulse(5);
  apb(1, REG_TRAIN_TIMER, 32'h0000_0077, data, error);
  check(!error, "first write after the release gave PSLVERR");
  expect_reg(REG_TRAIN_TIMER, 32'h0000_0077, 32'hFFFF_FFFF, "TRAIN_TIMER written in the first cycle after the release");

  // traffic across a reset
  fork
    begin
      for (int k = 0; k < 40; k++) begin
        apb(0, REG_ID, 32'h0, data, error);
        check(!error && data == 32'h424C_5410, $sformatf("ID read during reset traffic: error %0d data 0x%08h", error,
                                                         data));
      end
    end
    begin
      rx_cycles(20);
      rx_reset_pulse(7);
    end
  join
  check_reset_values("after a reset in traffic");
endtask

// BACKGROUND MONITOR

task automatic wait_bg_window(output bit seen, input longint timeout_cycles);
  logic [31:0] status;
  longint      start;
  start = cycle;
  seen = 0;
  do begin
    read_reg(REG_STATUS, status);
    rx_cycles(32);
  end while (!status[13] && cycle - start < timeout_cycles);
  while (status[13] && cycle - start < timeout_cycles) begin
    rx_cycles(64);
    read_reg(REG_STATUS, status);
  end
  seen = cycle - start < timeout_cycles;
endtask

task automatic train_to_mission(input logic [31:0] ctrl);
  partner_defaults();
  power_on();
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  write_reg(REG_EYE_CFG, 32'h0000_000A);         // n = 10, no settle
  write_reg(REG_BG_CFG, 32'h0100_0000);         // 256 slots between windows, no low eye
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CTRL, ctrl);
  fork partner_finish(); join_none
  wait_dut_state(SUP_MISSION, 40000);
  wait (u_partner.tx_mode == u_partner.PM_MISSION);
endtask

task automatic test_bg_results();
  logic [31:0] data;
  logic [31:0] heights [$];
  logic [31:0] status;
  logic [6:0]  code;
  bit          seen;
  int          minimum;
  #1;
  build_table();
  train_to_mission(32'h41);                      // START, BG_EN, CLIMB_EN 0

  if (BG_MONITOR == 0) begin
    code = afe_dac_code;
    write_reg(REG_IRQ_STATUS, 32'hFF);
    for (int k = 0; k < 400; k++) begin
      read_reg(REG_STATUS, status);
      check(!status[13], $sformatf("eye monitor busy in mission without a background monitor, STATUS 0x%08h", status));
      if (status[13]) break;
      rx_cycles(200);
    end
    check(afe_dac_code == code, "threshold code moved in mission without a background monitor");
    expect_reg(REG_BG_CFG, 32'h0, 32'hFFFF_FFFF, "BG_CFG without a background monitor");
    expect_reg(REG_BG_HEIGHT, 32'h0, 32'hFFFF_FFFF, "BG_HEIGHT without a background monitor");
    read_reg(REG_IRQ_STATUS, data);
    check(!data[IRQ_EYE_DONE] && !data[IRQ_LOW_EYE], $sformatf("IRQ_STATUS 0x%02h without a background monitor", data));
    expect_reg(REG_CNT_WINDOW, 32'h0, 32'hFFFF_FFFF, "CNT_WINDOW without a background monitor");
    return;
  end

  // The partner's c(-1) moves between windows, so that each window has its
  // own height.
  expect_reg(REG_BG_HEIGHT, 32'h0, 32'hFFFF_FFFF, "BG_HEIGHT before the first background window");
  for (int w = 0; w < 3; w++) begin
    wait_bg_window(seen, 800000);
    check(seen, $sformatf("background window %0d never ended", w));
    if (!seen) return;
    read_reg(REG_BG_HEIGHT, data);
    heights.push_back(data);
    $display("background window %0d at partner c(-1) %0d: BG_HEIGHT 0x%08h", w, u_partner.pc[1], data);
    check(data[31:24] != 0, $sformatf("background window %0d found a closed eye", w));
    minimum = data[7:0];
    if (data[15:8] < minimum) minimum = data[15:8];
    if (data[23:16] < minimum) minimum = data[23:16];
    check(data[31:24] == minimum, $sformatf("BG_HEIGHT minimum %0d, least of the three %0d", data[31:24], minimum));
    if (w < 2) u_partner.pc[1] = (w == 0) ? -7'sd4 : 7'sd0;
  end
  check(heights[1] != heights[0], "BG_HEIGHT did not change after the second window");
  check(heights[2] == heights[0], "BG_HEIGHT of the third window differs from the first at the same setting");
  read_reg(REG_IRQ_STATUS, data);
  check(!data[IRQ_LOW_EYE], "low eye with the threshold at 0");

  // low-eye threshold one above, then one below the measured minimum
  minimum = heights[2][31:24];
  write_reg(REG_BG_CFG, 32'h0100_0000 | 32'(minimum + 1));
  wait_bg_window(seen, 800000);
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_LOW_EYE], $sformatf("no low eye with the threshold %0d above the minimum %0d", minimum + 1, minimum));
  write_reg(REG_BG_CFG, 32'h0100_0000 | 32'(minimum - 1));
  rx_cycles(16);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  wait_bg_window(seen, 800000);
  read_reg(REG_BG_HEIGHT, data);
  check(data == heights[2], $sformatf("BG_HEIGHT 0x%08h moved at a fixed setting", data));
  read_reg(REG_IRQ_STATUS, data);
  check(!data[IRQ_LOW_EYE], $sformatf("low eye with the threshold %0d below the minimum %0d", minimum - 1, minimum));
endtask

// EYE WINDOW REPLAY

// A software window is replayed from the ports by the rules of the eye
// monitor: the code of every dwell on afe_dac_code, and the words on afe_dec
// and afe_err that the dwell counts. The ports are taken at the falling edge,
// where they hold the values that rising edge edge_count + 1 samples.
localparam int REPLAY_STEPS = 7;
localparam int REPLAY_CLOSED_OFFSET = 4;
localparam longint REPLAY_FIGURE_MAX = (64'd1 << 24) - 1;

bit          replay_armed = 0;                 // replay every accepted EYE_CMD START
bit          replay_on = 0;
int          replay_n = 10;
int          replay_settle = 0;
int          replay_length = 512;              // D
int          replay_period = 520;              // P
logic [13:0] replay_mask = 14'h3FFF;
longint      replay_access = -1;               // access edge of the START
longint      replay_first = -1;                // S_0
longint      replay_end = -1;                  // S_(j+1), once the last dwell is decided
int          replay_dwells;
int          replay_offset;                    // cycle within the dwell
int          replay_phase;                     // 0 search, 1 closed upper, 2 closed lower
int          replay_edge;                      // eye 0 upper, eye 0 lower, ... eye 2 lower
int          replay_step;
int          replay_code;
int          replay_next;
int          replay_worst;
int          replay_upper [3];
int          replay_lower [3];
int          replay_heights [3];
int          replay_minimum;
longint      replay_count;
longint      replay_hits;
longint      replay_saved;
longint      replay_figure;
int          replay_code_errors;
string       replay_code_error;

// changes of afe_dac_code outside a replayed window
logic [6:0]  code_seen = '0;
int          code_changes = 0;
longint      code_change_at = -1;

function automatic int replay_clamp(input int code);
  return (code > 63) ? 63 : (code < -64) ? -64 : code;
endfunction

task automatic replay_begin(input longint access);
  replay_on = 1;
  replay_access = access;
  replay_first = access + 2;
  replay_end = -1;
  replay_dwells = 0;
  replay_offset = 0;
  replay_phase = 0;
  replay_edge = 0;
  replay_step = REPLAY_STEPS - 1;
  replay_code = -64 + (1 << replay_step);
  for (int k = 0; k < 3; k++) begin
    replay_upper[k] = -64;
    replay_lower[k] = 63;
  end
  replay_count = 0;
  replay_hits = 0;
  replay_figure = 0;
  replay_code_errors = 0;
  replay_code_error = "";
endtask

task automatic replay_count_word();
  int level;
  int hit_error;
  case (replay_phase)
    0: begin
      level = (replay_edge & 1) ? replay_edge >> 1 : (replay_edge >> 1) + 1;
      hit_error = replay_edge & 1;
    end
    1: begin
      level = replay_worst + 1;
      hit_error = 0;
    end
    default: begin
      level = replay_worst;
      hit_error = 1;
    end
  endcase
  for (int g = 0; g < 14; g++) begin
    if (!replay_mask[g]) continue;
    for (int l = 8 * g; l < 8 * g + 8; l++) begin
      if (int'(afe_dec[2*l +: 2]) == level) begin
        replay_count++;
        if (int'(afe_err[l]) == hit_error) replay_hits++;
      end
    end
  end
endtask

task automatic replay_finish();
  replay_end = replay_first + longint'(replay_dwells + 1) * replay_period;
endtask

task automatic replay_decide();
  bit above;
  int eye;
  bit lower;
  above = (replay_hits << replay_n) > replay_count;
  case (replay_phase)
    0: begin
      eye = replay_edge >> 1;
      lower = replay_edge & 1;
      if (!above) begin
        if (lower) replay_lower[eye] = replay_code;
        else replay_upper[eye] = replay_code;
      end
      if (replay_step > 0) begin
        replay_step--;
        replay_next = lower ? replay_lower[eye] - (1 << replay_step) : replay_upper[eye] + (1 << replay_step);
      end else if (replay_edge < 5) begin
        replay_edge++;
        replay_step = REPLAY_STEPS - 1;
        replay_next = (replay_edge & 1) ? 63 - (1 << replay_step) : -64 + (1 << replay_step);
      end else begin
        for (int k = 0; k < 3; k++)
          replay_heights[k] = (replay_upper[k] > replay_lower[k]) ? replay_upper[k] - replay_lower[k] : 0;
        replay_minimum = replay_heights[0];
        replay_worst = 0;
        for (int k = 1; k < 3; k++)
          if (replay_heights[k] < replay_minimum) begin
            replay_minimum = replay_heights[k];
            replay_worst = k;
          end
        if (replay_minimum == 0) begin
          replay_phase = 1;
          replay_next = replay_clamp(replay_upper[replay_worst] + REPLAY_CLOSED_OFFSET);
        end else replay_finish();
      end
    end
    1: begin
      replay_saved = replay_hits;
      replay_phase = 2;
      replay_next = replay_clamp(replay_lower[replay_worst] - REPLAY_CLOSED_OFFSET);
    end
    default: begin
      replay_figure = replay_saved + replay_hits;
      if (replay_figure > REPLAY_FIGURE_MAX) replay_figure = REPLAY_FIGURE_MAX;
      replay_finish();
    end
  endcase
  replay_count = 0;
  replay_hits = 0;
endtask

task automatic replay_cycle(input longint now);
  if (int'($signed(afe_dac_code)) != replay_code) begin
    replay_code_errors++;
    if (replay_code_errors == 1)
      replay_code_error = $sformatf("afe_dac_code %0d in cycle S_0 + %0d (dwell %0d), expected %0d",
                                    $signed(afe_dac_code), now - replay_first, replay_dwells, replay_code);
  end
  if (replay_offset > replay_settle && replay_offset <= replay_settle + replay_length) replay_count_word();
  if (replay_offset == replay_settle + replay_length) replay_decide();
  replay_offset++;
  if (replay_offset == replay_period) begin
    replay_offset = 0;
    replay_dwells++;
    replay_code = replay_next;
    if (replay_end >= 0) replay_on = 0;
  end
endtask

always @(negedge rx_clk) begin
  longint now;
  now = edge_count + 1;
  if (replay_on && now >= replay_first) replay_cycle(now);
  else if (afe_dac_code !== code_seen) begin
    code_changes++;
    if (code_change_at < 0) code_change_at = now;
  end
  code_seen = afe_dac_code;
  if (replay_armed && !replay_on && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1
      && pslverr === 1'b0 && {paddr[11:2], 2'b00} == REG_EYE_CMD && pwdata[0] === 1'b1)
    replay_begin(now);
end

// EYE START AT AN AUTO TRAINING START

localparam int AUTO_FIRST = -16;               // access edges from the CDR lock rise
localparam int AUTO_LAST = 16;
localparam int STOP_FIRST = 2;                 // access edges from the STOP's
localparam int STOP_LAST = 16;

task automatic read_eye_results(output logic [31:0] values [5]);
  read_reg(REG_EYE_HEIGHT, values[0]);
  read_reg(REG_EYE_CLOSED, values[1]);
  for (int k = 0; k < 3; k++) read_reg(REG_EYE_EDGE0 + 12'(4 * k), values[2 + k]);
endtask

function automatic string result_names(int index);
  case (index)
    0:       return "EYE_HEIGHT";
    1:       return "EYE_CLOSED";
    default: return $sformatf("EYE_EDGE%0d", index - 2);
  endcase
endfunction

// Register values of the replayed window
function automatic void replay_results(output logic [31:0] values [5]);
  values[0] = {8'(replay_minimum), 8'(replay_heights[2]), 8'(replay_heights[1]), 8'(replay_heights[0])};
  values[1] = {6'd0, 2'(replay_worst), 24'(replay_figure)};
  for (int k = 0; k < 3; k++) values[2 + k] = {16'd0, 8'(replay_lower[k]), 8'(replay_upper[k])};
endfunction

// common trial start
task automatic eye_trial_prepare(input string what, input int index, input logic [2:0] state,
                                 output logic [31:0] kept [5], output logic [6:0] code_before);
  logic [31:0] status;
  for (int t = 0; t < 4; t++) u_partner.pc[t] = u_partner.preset_tab[0][t];
  if (index % 2) u_partner.pc[1] = -7'sd4;      // heights differ from the last trial's
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_CNT_WINDOW, 32'h0);
  rx_cycles(16);
  read_reg(REG_STATUS, status);
  check(status[2:0] == state && !status[13],
        $sformatf("%s: STATUS 0x%08h before the trial, expected state %0d and the eye monitor idle", what, status,
                  state));
  read_eye_results(kept);
  code_before = afe_dac_code;
  code_changes = 0;
  code_change_at = -1;
endtask

// A START either gets PSLVERR and changes nothing, or runs the replayed
// window to its end. The supervisor then settles in final_state.
task automatic eye_start_outcome(input string what, input int index, input bit error, input bit climb,
                                 input logic [2:0] final_state, input logic [31:0] kept [5],
                                 input logic [6:0] code_before);
  logic [31:0] status;
  logic [31:0] early;
  logic [31:0] data;
  logic [31:0] seen [5];
  logic [31:0] expected [5];
  longint      start;
  bit          read_error;
  bit          busy_early;
  bit          busy_end;
  bit          done;
  int          end_shift;

  // Refused: nothing changes. The climber cannot start a window this soon,
  // because the request engine runs init first.
  if (error) begin
    read_reg(REG_STATUS, status);
    read_reg(REG_IRQ_STATUS, data);
    read_eye_results(seen);
    check(!status[13], $sformatf("%s: PSLVERR, but STATUS 0x%08h shows the eye monitor busy", what, status));
    check(!data[IRQ_EYE_DONE], $sformatf("%s: PSLVERR, but IRQ_STATUS 0x%02h has the eye-done bit", what, data));
    check(afe_dac_code == code_before && code_changes == 0,
          $sformatf("%s: PSLVERR, but afe_dac_code moved from %0d in cycle %0d", what, $signed(code_before),
                    code_change_at));
    foreach (seen[i])
      check(seen[i] == kept[i], $sformatf("%s: PSLVERR, but %s changed from 0x%08h to 0x%08h", what,
                                             result_names(i), kept[i], seen[i]));
    $display("%s: PSLVERR", what);
    if (climb) return;

    // no window over the length of a closed one
    rx_cycles(44 * replay_period + 64);
    read_reg(REG_STATUS, status);
    read_reg(REG_IRQ_STATUS, data);
    read_eye_results(seen);
    check(code_changes == 0, $sformatf("%s: PSLVERR, but afe_dac_code moved in cycle %0d", what, code_change_at));
    check(!status[13] && !data[IRQ_EYE_DONE], $sformatf("%s: PSLVERR, then STATUS 0x%08h and IRQ_STATUS 0x%02h",
                                                        what, status, data));
    foreach (seen[i])
      check(seen[i] == kept[i], $sformatf("%s: PSLVERR, but %s later changed from 0x%08h to 0x%08h", what,
                                             result_names(i), kept[i], seen[i]));
    expect_reg(REG_CNT_WINDOW, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: CNT_WINDOW after PSLVERR", what));
    check(status[2:0] == final_state, $sformatf("%s: state %0d, expected %0d", what, status[2:0], final_state));
    return;
  end

  // Accepted: the window runs to its end. Busy is high from T + 1 to
  // S_(j+1), read in the last busy cycle or in the first idle one by turns.
  read_reg(REG_STATUS, early);
  busy_early = early[13];
  if (!busy_early && replay_code_errors > 0) begin
    check(0, $sformatf({"%s: accepted without PSLVERR, but no window started (STATUS 0x%08h after the write, ",
                        "%s)"}, what, early, replay_code_error));
    return;
  end
  start = cycle;
  while (replay_end < 0 && cycle - start < 46 * replay_period) sync_edge();
  if (replay_end < 0) begin
    check(0, $sformatf("%s: the replayed window did not end within %0d cycles", what, 46 * replay_period));
    return;
  end
  end_shift = index % 2;
  apb_at(replay_end + end_shift, 0, REG_STATUS, 32'h0, status, read_error);
  busy_end = status[13];
  while (irq_rise_edge <= replay_access && edge_count < replay_end + 64) sync_edge();
  done = irq_rise_edge > replay_access;
  read_reg(REG_IRQ_STATUS, data);
  check(busy_early, $sformatf("%s: accepted, but STATUS 0x%08h right after the write shows the eye monitor idle",
                              what, early));
  check(busy_end == (end_shift == 0), $sformatf("%s: eye busy %0d at S_(j+1) + %0d, expected %0d", what, busy_end,
                                                 end_shift, end_shift == 0));
  // The done pulse comes in cycle S_(j+1) + 1, so IRQ_STATUS has the bit from
  // S_(j+1) + 2 and the registered irq follows in S_(j+1) + 3.
  check(done && irq_rise_edge == replay_end + 3,
        $sformatf("%s: eye-done interrupt at edge %0d, expected %0d", what, done ? irq_rise_edge : -1,
                  replay_end + 3));
  check(data[IRQ_EYE_DONE], $sformatf("%s: IRQ_STATUS 0x%02h after the window lacks the eye-done bit", what, data));
  check(replay_code_errors == 0, $sformatf("%s: %0d cycles off the replayed codes, first %s", what,
                                           replay_code_errors, replay_code_error));
  replay_results(expected);
  read_eye_results(seen);
  foreach (seen[i])
    check(seen[i] == expected[i], $sformatf("%s: %s 0x%08h, the replayed window gives 0x%08h (before 0x%08h)",
                                             what, result_names(i), seen[i], expected[i], kept[i]));
  expect_reg(REG_CNT_WINDOW, 32'h1, 32'hFFFF_FFFF, $sformatf("%s: CNT_WINDOW after the window", what));
  $display("%s: accepted, %0d dwells from edge %0d to %0d, irq at %0d, EYE_HEIGHT 0x%08h", what, replay_dwells,
           replay_first, replay_end, irq_rise_edge, seen[0]);

  // The climber's first window follows the software one. Its dwell 0 code
  // comes no earlier than S_(j+1) + 2, since a start while busy is ignored.
  if (climb) begin
    start = cycle;
    while (code_change_at < 0 && cycle - start < 40000) sync_edge();
    check(code_change_at >= 0, $sformatf("%s: no climber window within 40,000 cycles of the software one", what));
    if (code_change_at >= 0) begin
      check(code_change_at >= replay_end + 2, $sformatf("%s: afe_dac_code moved in cycle %0d, the window ends at %0d",
                                                        what, code_change_at, replay_end));
      $display("%s: climber window code from edge %0d", what, code_change_at);
    end
  end else begin
    read_reg(REG_STATUS, status);
    check(code_changes == 0, $sformatf("%s: afe_dac_code moved outside the window in cycle %0d", what,
                                       code_change_at));
    check(status[2:0] == final_state, $sformatf("%s: state %0d, expected %0d", what, status[2:0], final_state));
  end
endtask

// The supervisor is idle with CDR lock low and AUTO set. afe_cdr_lock rises
// just after edge R, and the EYE_CMD START has its access phase at edge
// R + offset.
task automatic auto_start_trial(input int index, input int offset, input bit climb, output bit accepted);
  logic [31:0] data;
  logic [31:0] kept [5];
  logic [6:0]  code_before;
  longint      rise;
  bit          error;
  string       what;

  what = $sformatf("EYE_CMD START %0d cycles from the CDR lock rise", offset);

  // known idle state
  replay_on = 0;
  afe_cdr_lock = 1'b0;
  rx_cycles(8);
  write_reg(REG_CTRL, 32'(1) << CTRL_STOP);
  wait_dut_state(SUP_IDLE, 2000);
  wait_eye_idle(60000);
  write_reg(REG_CTRL, (32'(1) << CTRL_AUTO) | (climb ? 32'(1) << CTRL_CLIMB_EN : 32'h0));
  eye_trial_prepare(what, index, SUP_IDLE, kept, code_before);

  // lock rise and START
  rise = edge_count + 4 - AUTO_FIRST;
  fork
    begin
      while (edge_count < rise) sync_edge();
      afe_cdr_lock = 1'b1;
    end
    apb_at(rise + offset, 1, REG_EYE_CMD, 32'h1, data, error);
  join
  accepted = !error;
  eye_start_outcome(what, index, error, climb, SUP_LOCAL_DONE, kept, code_before);
endtask

// The supervisor waits in local done with CDR lock high. CTRL is written
// with STOP, and AUTO or not, at edge W, and the EYE_CMD START has its access
// phase at edge W + gap. With AUTO the supervisor leaves idle again at once.
task automatic stop_start_trial(input int index, input int gap, input bit auto_start, output bit accepted);
  logic [31:0] kept [5];
  logic [31:0] ctrl;
  logic [6:0]  code_before;
  bit          stop_error;
  bit          error;
  string       what;

  what = $sformatf("EYE_CMD START %0d cycles after STOP %s AUTO", gap, auto_start ? "with" : "without");

  // training ended in local done
  replay_on = 0;
  afe_cdr_lock = 1'b1;
  write_reg(REG_CTRL, 32'(1) << CTRL_AUTO);
  wait_dut_state(SUP_LOCAL_DONE, 40000);
  wait_eye_idle(60000);
  eye_trial_prepare(what, index, SUP_LOCAL_DONE, kept, code_before);

  // STOP and START
  ctrl = (32'(1) << CTRL_STOP) | (auto_start ? 32'(1) << CTRL_AUTO : 32'h0);
  apb_write_pair(edge_count + 4, gap, REG_CTRL, ctrl, REG_EYE_CMD, 32'h1, stop_error, error);
  check(!stop_error, $sformatf("%s: CTRL 0x%08h got PSLVERR", what, ctrl));
  accepted = !error;
  eye_start_outcome(what, index, error, 0, auto_start ? SUP_LOCAL_DONE : SUP_IDLE, kept, code_before);
endtask

// The outcomes of a sweep go from accepted to refused exactly once.
task automatic check_sweep(input bit accepted [$], input int first, input string from);
  int    changes;
  int    last_accepted;
  int    last;
  string pattern;
  changes = 0;
  last = first + accepted.size() - 1;
  last_accepted = first - 1;
  pattern = "";
  foreach (accepted[i]) begin
    pattern = {pattern, accepted[i] ? "a" : "r"};
    if (accepted[i]) last_accepted = first + i;
    if (i > 0 && accepted[i] != accepted[i - 1]) changes++;
  end
  $display("EYE_CMD START from %0d to %0d cycles %s (a accepted, r PSLVERR): %s", first, last, from, pattern);
  check(accepted[0], $sformatf("START %0d cycles %s refused, the sweep does not start in idle", first, from));
  check(!accepted[accepted.size() - 1], $sformatf("START %0d cycles %s accepted, the sweep ends in idle", last,
                                                  from));
  check(changes == 1, $sformatf("the outcome changes %0d times over the sweep (%s), expected once", changes, pattern));
  $display("last accepted START %0d cycles %s", last_accepted, from);
endtask

// The partner never sends READY, so each training ends in local done. With
// +CLIMB_EN=1 the climber trains and its first window must wait for ours.
// +VIA=STOP reaches the AUTO start by a STOP from local done with CDR lock
// high, instead of by the lock rise.
task automatic test_eye_start_at_auto();
  int    climb;
  string via;
  bit    accepted [$];
  bit    outcome;
  #1;
  build_table();
  partner_defaults();
  climb = 0;
  via = "LOCK";
  void'($value$plusargs("CLIMB_EN=%d", climb));
  void'($value$plusargs("VIA=%s", via));
  power_on();
  afe_cdr_lock = 1'b0;
  wait_partner_lock(40000);
  wait_dut_lock(40000);
  write_reg(REG_EYE_CFG, 32'h0000_000A);         // n = 10, no settle
  write_reg(REG_EYE_MASK, 32'h0000_3FFF);
  write_reg(REG_IRQ_ENABLE, 32'(1) << IRQ_EYE_DONE);
  replay_n = 10;
  replay_settle = 0;
  replay_length = 1 << (replay_n - 1);
  replay_period = replay_settle + replay_length + 8;
  replay_mask = 14'h3FFF;
  replay_armed = 1;

  case (via)
    "LOCK": begin
      for (int offset = AUTO_FIRST; offset <= AUTO_LAST; offset++) begin
        auto_start_trial(offset - AUTO_FIRST, offset, climb != 0, outcome);
        accepted.push_back(outcome);
      end
      afe_cdr_lock = 1'b0;
      rx_cycles(8);
      write_reg(REG_CTRL, 32'(1) << CTRL_STOP);
      check_sweep(accepted, AUTO_FIRST, "from the CDR lock rise");
    end
    "STOP": begin
      check(climb == 0, "+VIA=STOP trains with CLIMB_EN 0 only");

      // A STOP without AUTO leaves the supervisor idle, so the closest pair must run a window.
      stop_start_trial(0, STOP_FIRST, 0, outcome);
      check(outcome, $sformatf("EYE_CMD START %0d cycles after STOP without AUTO refused in idle", STOP_FIRST));

      // An access phase one cycle after the STOP's cannot be placed, because
      // the START needs its setup phase in between.
      for (int gap = STOP_FIRST; gap <= STOP_LAST; gap++) begin
        stop_start_trial(gap - STOP_FIRST + 1, gap, 1, outcome);
        accepted.push_back(outcome);
      end
      write_reg(REG_CTRL, 32'(1) << CTRL_STOP);
      check_sweep(accepted, STOP_FIRST, "after the STOP");
    end
    default: check(0, $sformatf("+VIA=%s, expected LOCK or STOP", via));
  endcase
endtask

// DISPATCH

task automatic run_regs_test(input string name);
  case (name)
    "reg_reset_values":  test_reg_reset_values();
    "reg_access":        test_reg_access();
    "reg_meetings":      test_reg_meetings();
    "reg_saturate":      test_reg_saturate();
    "reg_reset_access":  test_reg_reset_access();
    "bg_results":        test_bg_results();
    "eye_start_at_auto": test_eye_start_at_auto();
    default:             check(0, $sformatf("unknown test %s", name));
  endcase
endtask
