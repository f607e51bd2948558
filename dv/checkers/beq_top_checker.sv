module beq_top_checker #(
    parameter LANES    = 112,
    parameter MLSD     = 1,
    parameter FFE_POST = 5
) (
    rx_clk,
    rx_rst_n,
    beq_rst_sync_n,
    adc_valid,
    adapt_freeze,
    dfe_valid,
    pcs_valid,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    beq_coef_taps,
    beq_coef_level,
    beq_coef_h1,
    beq_gate_mlsd,
    beq_gate_adapt,
    beq_gate_mon,
    beq_gate_thr,
    beq_reg_thr_enable,
    beq_reg_mode_request,
    beq_out_mlsd_enable,
    beq_out_mode_in_use,
    beq_out_switch_busy,
    beq_out_drop_word
);

  `include "beq_defs.vh"
  `include "beq_regs.vh"

  localparam int NTAPS = FFE_POST + BEQ_FFE_PRE + 1;

  input logic rx_clk;
  input logic rx_rst_n;
  input logic beq_rst_sync_n;
  input logic adc_valid;
  input logic adapt_freeze;
  input logic dfe_valid;
  input logic pcs_valid;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [BEQ_APB_ADDR_W-1:0] paddr;
  input logic [BEQ_APB_DATA_W-1:0] pwdata;
  input logic [BEQ_APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic [BEQ_COEF_W*NTAPS-1:0] beq_coef_taps;
  input logic [BEQ_LEVEL_W-1:0] beq_coef_level;
  input logic [BEQ_H1_W-1:0] beq_coef_h1;
  input logic beq_gate_mlsd;
  input logic beq_gate_adapt;
  input logic beq_gate_mon;
  input logic beq_gate_thr;
  input logic beq_reg_thr_enable;
  input logic beq_reg_mode_request;
  input logic beq_out_mlsd_enable;
  input logic beq_out_mode_in_use;
  input logic beq_out_switch_busy;
  input logic beq_out_drop_word;

  localparam int COEFS = NTAPS + 2;  // taps, then L, then h1
  localparam int MLSD_LAG = BEQ_LAT_DATA_MLSD - BEQ_LAT_DFE;
  localparam int SWITCH_TO_MLSD_LAST = BEQ_SWITCH_FILL + BEQ_LAT_GAP - 1;  // in progress to e + 46
  localparam int SWITCH_TO_DFE_LAST = BEQ_LAT_GAP - 1;  // in progress to e + 31
  localparam int MON_TAIL = BEQ_LAT_DISAGREE - BEQ_LAT_MON;  // monitor edge to the last result edge
  localparam int ADAPT_HISTORY = BEQ_LAT_UPDATE + 1;

  wire        rst_n = beq_rst_sync_n;
  wire        access = psel && penable && pready;
  wire [11:0] offset = {paddr[11:2], 2'b00};

  wire [BEQ_COEF_W*NTAPS+BEQ_LEVEL_W+BEQ_H1_W-1:0] coef_set = {
    beq_coef_h1, beq_coef_level, beq_coef_taps
  };

  // ADDRESS MAP
  function automatic bit mapped(logic [11:0] address);
    case (address)
      BEQ_REG_ID, BEQ_REG_BUILD, BEQ_REG_CTRL, BEQ_REG_MODE, BEQ_REG_STATUS, BEQ_REG_DROP_COUNT,
      BEQ_REG_COMMIT, BEQ_REG_ADAPT_CTRL, BEQ_REG_ADAPT_GEAR, BEQ_REG_ADAPT_MASK,
      BEQ_REG_ADAPT_STATUS, BEQ_REG_LIMIT_FLAGS, BEQ_REG_SETTLE_CTRL, BEQ_REG_MON_CTRL,
      BEQ_REG_LEVEL, BEQ_REG_H1, BEQ_REG_IRQ_STATUS, BEQ_REG_IRQ_ENABLE, BEQ_REG_MSE,
      BEQ_REG_DISAGREE, BEQ_REG_MSE_THR, BEQ_REG_MON_STATUS:
      return 1;
      default:
      return (address >= BEQ_REG_TAP0 && address < BEQ_REG_TAP0 + 12'(4 * BEQ_MAX_TAPS)) ||
          (address >= BEQ_REG_LIMIT0 && address < BEQ_REG_LIMIT0 + 12'(4 * BEQ_COEFS));
    endcase
  endfunction

  function automatic bit read_only(logic [11:0] address);
    case (address)
      BEQ_REG_ID, BEQ_REG_BUILD, BEQ_REG_STATUS, BEQ_REG_ADAPT_STATUS, BEQ_REG_MSE,
      BEQ_REG_DISAGREE, BEQ_REG_MON_STATUS:
      return 1;
      default: return 0;
    endcase
  endfunction

  wire expect_error = !mapped(offset) || (pwrite && read_only(offset)) ||
      (pwrite && MLSD == 0 && offset == BEQ_REG_MODE && pwdata[0]);

  // The models follow the writes that the specification accepts, so that a
  // wrong PSLVERR is reported once and does not also derail them.
  wire write_done = access && pwrite && !expect_error;
  wire commit_now = write_done && offset == BEQ_REG_COMMIT && pwdata[BEQ_COMMIT_GO];
  wire coef_reset_now = write_done && offset == BEQ_REG_COMMIT && pwdata[BEQ_COMMIT_RESET];

  // APB RESPONSE
  assert property (@(posedge rx_clk) !rx_rst_n |-> !pready)
  else $error("beq: PREADY high while rx_rst_n is low");

  assert property (@(posedge rx_clk) !rst_n |-> !pready)
  else $error("beq: PREADY high in reset");

  assert property (@(posedge rx_clk) rst_n |-> pready)
  else $error("beq: PREADY low outside reset");

  assert property (@(posedge rx_clk) !rst_n |-> !(psel && penable && pready))
  else $error("beq: an access completed in reset");

  assert property (@(posedge rx_clk) pslverr |-> access)
  else $error("beq: PSLVERR without an access");

  assert property (@(posedge rx_clk) disable iff (!rst_n) access |-> pslverr == expect_error)
  else $error("beq: PSLVERR %0d for offset 0x%03h, expected %0d", pslverr, offset, expect_error);

  assert property (@(posedge rx_clk) disable iff (!rst_n) access && !pwrite |-> !$isunknown(prdata))
  else $error("beq: unknown PRDATA");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && !mapped(offset) |-> prdata == 32'd0)
  else $error("beq: unmapped offset 0x%03h read 0x%08h", offset, prdata);

  // RESET AND UNKNOWN VALUES
  // From a random start the synchronizer output can begin at 0, and then the
  // simulator clears the valid registers only at the first clock edge, so the
  // check starts one edge into reset.
  int unsigned reset_edges = 0;

  always @(posedge rx_clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  assert property (@(posedge rx_clk) !rst_n && reset_edges > 0 |-> !dfe_valid && !pcs_valid)
  else $error("beq: a valid output high in reset");

  assert property (@(posedge rx_clk) !rst_n && reset_edges > 0 |-> !irq)
  else $error("beq: irq high in reset");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr, irq, dfe_valid, pcs_valid}
  ))
  else $error("beq: unknown control output");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !$isunknown(
      {
        coef_set,
        beq_gate_mlsd,
        beq_gate_adapt,
        beq_gate_mon,
        beq_gate_thr,
        beq_reg_thr_enable,
        beq_reg_mode_request,
        beq_out_mlsd_enable,
        beq_out_mode_in_use,
        beq_out_switch_busy,
        beq_out_drop_word
      }
  ))
  else $error("beq: unknown control state");

  // REGISTERS FOLLOWED FROM THE APB
  logic                    adapt_enable;
  logic [BEQ_COEFS-1:0]    adapt_mask;
  logic                    mode_register;
  logic                    thr_enable;
  logic                    mon_enable;
  logic [BEQ_WIN_W-1:0]    win_log2;
  logic [BEQ_WIN_W-1:0]    period_log2;
  logic [BEQ_IRQS-1:0]     irq_enable;

  function automatic bit adapted(int c);
    return c != BEQ_FFE_PRE && (c < NTAPS || c == BEQ_COEF_L || c == BEQ_COEF_H1);
  endfunction

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_enable  <= 1'b0;
      adapt_mask    <= '0;
      mode_register <= MLSD != 0;
      thr_enable    <= 1'b1;
      mon_enable    <= 1'b0;
      win_log2      <= BEQ_MON_WIN_RESET;
      period_log2   <= BEQ_MON_PERIOD_RESET;
      irq_enable    <= '0;
    end else if (write_done) begin
      case (offset)
        BEQ_REG_ADAPT_CTRL: adapt_enable <= pwdata[BEQ_ADAPT_EN];
        BEQ_REG_MODE:       mode_register <= pwdata[0];
        BEQ_REG_CTRL:       thr_enable <= pwdata[BEQ_CTRL_THR_EN];
        BEQ_REG_IRQ_ENABLE: irq_enable <= pwdata[BEQ_IRQS-1:0];
        BEQ_REG_MON_CTRL: begin
          mon_enable  <= pwdata[BEQ_MON_EN];
          win_log2    <= pwdata[BEQ_MON_WIN_LSB+:BEQ_WIN_W];
          period_log2 <= pwdata[BEQ_MON_PERIOD_LSB+:BEQ_WIN_W];
        end
        BEQ_REG_ADAPT_MASK:
        for (int c = 0; c < BEQ_COEFS; c++) adapt_mask[c] <= adapted(c) && pwdata[c];
        default: ;
      endcase
    end
  end

  // ADAPTATION WORDS
  // Bit k, as sampled at edge m, tells whether word m - 1 - k was an
  // adaptation word, so bit 10 marks the update edge m.
  wire                      adapt_word_now = adc_valid && !adapt_freeze && adapt_enable;
  logic [ADAPT_HISTORY-1:0] adapt_history;
  logic                     commit_before;  // commit or coefficient reset at the previous edge

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_history <= '0;
      commit_before <= 1'b0;
    end else begin
      adapt_history <= {adapt_history[ADAPT_HISTORY-2:0], adapt_word_now};
      commit_before <= commit_now || coef_reset_now;
    end
  end

  wire update_now = adapt_history[BEQ_LAT_UPDATE-1];

  // COEFFICIENT SET
  // Shadows, written flags, limits and the active set rebuilt from the APB
  // writes. Positions 0 to NTAPS-1 of the local set are the taps, then L and
  // h1. An adapted coefficient is known exactly until an adaptation update,
  // and again from its next commit or coefficient reset.
  localparam int TAP_W = BEQ_COEF_W;
  localparam int LOCAL_L = NTAPS;
  localparam int LOCAL_H1 = NTAPS + 1;

  int   coef_now      [COEFS];  // the nets, each in its own format
  int   shadow        [COEFS];
  int   active        [COEFS];
  logic written       [COEFS];
  logic known         [COEFS];
  int   limit_shadow_lo[COEFS];
  int   limit_shadow_hi[COEFS];
  logic limit_written [COEFS];
  int   limit_lo      [COEFS];  // limits in force
  int   limit_hi      [COEFS];

  always_comb begin
    for (int c = 0; c < NTAPS; c++) coef_now[c] = int'($signed(beq_coef_taps[TAP_W*c+:TAP_W]));
    coef_now[LOCAL_L]  = int'(beq_coef_level);
    coef_now[LOCAL_H1] = int'($signed(beq_coef_h1));
  end

  // RESET VALUES
  function automatic int reset_value(int c);
    if (c == BEQ_FFE_PRE) return int'(BEQ_MAIN_RESET);
    if (c == LOCAL_L) return int'(BEQ_LEVEL_RESET);
    if (c == LOCAL_H1) return int'($signed(BEQ_H1_RESET));
    return 0;
  endfunction

  function automatic int lower_reset(int c);
    if (c == LOCAL_L) return 0;
    if (c == LOCAL_H1) return -(1 << (BEQ_H1_W - 1));
    return -(1 << (TAP_W - 1));
  endfunction

  function automatic int upper_reset(int c);
    if (c == LOCAL_L) return (1 << BEQ_LEVEL_W) - 1;
    if (c == LOCAL_H1) return (1 << (BEQ_H1_W - 1)) - 1;
    return (1 << (TAP_W - 1)) - 1;
  endfunction

  // Coefficient index of position c of the local set, and the reverse.
  function automatic int global_index(int c);
    if (c == LOCAL_L) return BEQ_COEF_L;
    if (c == LOCAL_H1) return BEQ_COEF_H1;
    return c;
  endfunction

  function automatic int local_index(int g);
    if (g == BEQ_COEF_L) return LOCAL_L;
    if (g == BEQ_COEF_H1) return LOCAL_H1;
    return g < NTAPS ? g : -1;
  endfunction

  function automatic bit local_adapted(int c);
    return c != BEQ_FFE_PRE;
  endfunction

  function automatic int coef_index(logic [11:0] address);
    if (address == BEQ_REG_LEVEL) return LOCAL_L;
    if (address == BEQ_REG_H1) return LOCAL_H1;
    for (int j = 0; j < NTAPS; j++) if (address == BEQ_REG_TAP0 + 12'(4 * j)) return j;
    return -1;
  endfunction

  // Local position of the LIMIT word at an address, -1 for the main tap,
  // taps the build does not have and other addresses.
  function automatic int limit_index(logic [11:0] address);
    for (int g = 0; g < BEQ_COEFS; g++)
      if (address == BEQ_REG_LIMIT0 + 12'(4 * g) && adapted(g)) return local_index(g);
    return -1;
  endfunction

  // One field of a register word in the format of position c.
  function automatic int field(int c, logic [31:0] word, int lsb);
    if (c == LOCAL_L) return int'(word[lsb+:BEQ_LEVEL_W]);
    if (c == LOCAL_H1) return int'($signed(word[lsb+:BEQ_H1_W]));
    return int'($signed(word[lsb+:TAP_W]));
  endfunction

  function automatic logic [31:0] coef_word(int c, int value);
    if (c == LOCAL_L) return 32'(unsigned'(BEQ_LEVEL_W'(value)));
    if (c == LOCAL_H1) return 32'(signed'(BEQ_H1_W'(value)));
    return 32'(signed'(TAP_W'(value)));
  endfunction

  function automatic logic [31:0] limit_word(int c, int lo, int hi);
    if (c == LOCAL_H1)
      return (32'(unsigned'(BEQ_H1_W'(hi))) << BEQ_LIMIT_UPPER_LSB) |
          (32'(unsigned'(BEQ_H1_W'(lo))) << BEQ_LIMIT_LOWER_LSB);
    return (32'(unsigned'(TAP_W'(hi))) << BEQ_LIMIT_UPPER_LSB) | (32'(unsigned'(TAP_W'(lo))) << BEQ_LIMIT_LOWER_LSB);
  endfunction

  // Upper limit first, then the lower one, so the lower limit wins where the
  // two cross.
  function automatic int clamp(int value, int lo, int hi);
    if (value > hi) value = hi;
    if (value < lo) value = lo;
    return value;
  endfunction

  function automatic bit inside_limits(int value, int lo, int hi);
    return value == clamp(value, lo, hi);
  endfunction

  // A commit with neither a coefficient nor a limit written changes nothing.
  logic anything_written;
  logic load_now;

  always_comb begin
    anything_written = 1'b0;
    for (int c = 0; c < COEFS; c++) anything_written |= written[c] || limit_written[c];
  end

  assign load_now = coef_reset_now || (commit_now && anything_written);

  // Limits in force after the edge, and what the edge loads.
  int   next_lo    [COEFS];
  int   next_hi    [COEFS];
  int   loaded     [COEFS];
  logic loaded_known[COEFS];

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      next_lo[c] = (load_now && limit_written[c]) ? limit_shadow_lo[c] : limit_lo[c];
      next_hi[c] = (load_now && limit_written[c]) ? limit_shadow_hi[c] : limit_hi[c];
      if (coef_reset_now) begin
        loaded[c]       = reset_value(c);
        loaded_known[c] = 1'b1;
      end else if (written[c]) begin
        loaded[c]       = shadow[c];
        loaded_known[c] = 1'b1;
      end else begin
        loaded[c]       = active[c];
        loaded_known[c] = known[c] && !(update_now && local_adapted(c));
      end
      if (local_adapted(c)) loaded[c] = clamp(loaded[c], next_lo[c], next_hi[c]);
    end
  end

  // Coefficients that a load edge clamped, flagged one edge later, and the
  // flags that must read 1 until software clears them.
  logic [BEQ_COEFS-1:0] clamp_pending;
  logic [BEQ_COEFS-1:0] clamp_flags;
  logic                 clamp_irq;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COEFS; c++) begin
        shadow[c]          <= reset_value(c);
        active[c]          <= reset_value(c);
        written[c]         <= 1'b0;
        known[c]           <= 1'b1;
        limit_shadow_lo[c] <= lower_reset(c);
        limit_shadow_hi[c] <= upper_reset(c);
        limit_written[c]   <= 1'b0;
        limit_lo[c]        <= lower_reset(c);
        limit_hi[c]        <= upper_reset(c);
      end
      clamp_pending <= '0;
      clamp_flags   <= '0;
      clamp_irq     <= 1'b0;
    end else begin
      // LOAD EDGES
      clamp_pending <= '0;
      if (load_now) begin
        for (int c = 0; c < COEFS; c++) begin
          active[c]        <= loaded[c];
          known[c]         <= loaded_known[c];
          limit_lo[c]      <= next_lo[c];
          limit_hi[c]      <= next_hi[c];
          written[c]       <= 1'b0;
          limit_written[c] <= 1'b0;
          if (coef_reset_now) shadow[c] <= reset_value(c);
          if (loaded_known[c] && local_adapted(c) &&
              loaded[c] != (coef_reset_now ? reset_value(c) : written[c] ? shadow[c] : active[c]))
            clamp_pending[global_index(c)] <= 1'b1;
        end
      end else begin
        for (int c = 0; c < COEFS; c++) if (update_now && local_adapted(c)) known[c] <= 1'b0;
        if (commit_now) for (int c = 0; c < COEFS; c++) written[c] <= 1'b0;
      end

      // SHADOW WRITES
      if (write_done && coef_index(offset) >= 0) begin
        shadow[coef_index(offset)]  <= field(coef_index(offset), pwdata, 0);
        written[coef_index(offset)] <= 1'b1;
      end
      if (write_done && limit_index(offset) >= 0) begin
        limit_shadow_lo[limit_index(offset)] <= field(limit_index(offset), pwdata, BEQ_LIMIT_LOWER_LSB);
        limit_shadow_hi[limit_index(offset)] <= field(limit_index(offset), pwdata, BEQ_LIMIT_UPPER_LSB);
        limit_written[limit_index(offset)]   <= 1'b1;
      end

      // FLAGS OF COMMIT CLAMPS
      // A clearing write loses against an event at its own edge.
      begin
        logic [BEQ_COEFS-1:0] flags;
        logic                 irq_bit;
        flags   = clamp_flags;
        irq_bit = clamp_irq;
        if (write_done && offset == BEQ_REG_LIMIT_FLAGS) flags &= ~pwdata[BEQ_COEFS-1:0];
        if (write_done && offset == BEQ_REG_IRQ_STATUS && pwdata[BEQ_IRQ_LIMIT]) irq_bit = 1'b0;
        clamp_flags <= flags | clamp_pending;
        clamp_irq   <= irq_bit || clamp_pending != '0;
      end
    end
  end

  logic [COEFS-1:0] set_mismatch;

  always_comb
    for (int c = 0; c < COEFS; c++) set_mismatch[c] = known[c] && coef_now[c] != active[c];

  assert property (@(posedge rx_clk) disable iff (!rst_n) set_mismatch == '0)
  else $error("beq: active coefficient set 0x%h differs from the written set in positions 0x%h",
              $sampled(coef_set), $sampled(set_mismatch));

  // The set changes only at an edge that can be a set boundary.
  logic may_change;

  always @(posedge rx_clk or negedge rst_n)
    if (!rst_n) may_change <= 1'b0;
    else may_change <= commit_now || coef_reset_now || update_now;

  assert property (@(posedge rx_clk) disable iff (!rst_n) $changed(coef_set) |-> may_change)
  else $error("beq: coefficient set changed at an edge without a commit, coefficient reset or update");

  // LIMITS
  // Every set in use lies within the limits in force for it. The limits in
  // force change only at a commit or coefficient reset edge, which clamps the
  // set it makes, so the check holds at every edge.
  logic [COEFS-1:0] limit_violation;

  always_comb
    for (int c = 0; c < COEFS; c++)
      limit_violation[c] = local_adapted(c) && !inside_limits(coef_now[c], limit_lo[c], limit_hi[c]);

  assert property (@(posedge rx_clk) disable iff (!rst_n) limit_violation == '0)
  else $error("beq: coefficients at positions 0x%h outside the limits in force (set 0x%h)", $sampled(limit_violation),
              $sampled(coef_set));

  // Reads return the active set and the limits in force, never the shadows.
  int read_index;
  int read_limit_index;

  always_comb begin
    read_index       = coef_index(offset);
    read_limit_index = limit_index(offset);
  end

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && read_index >= 0 |-> prdata == coef_word(read_index, coef_now[read_index]))
  else $error("beq: coefficient read 0x%03h = 0x%08h, the active value is %0d", offset, prdata,
              $sampled(coef_now[read_index]));

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && read_limit_index >= 0 |->
      prdata == limit_word(read_limit_index, limit_lo[read_limit_index], limit_hi[read_limit_index]))
  else $error("beq: LIMIT read 0x%03h = 0x%08h, the limits in force are %0d to %0d", offset, prdata,
              $sampled(limit_lo[read_limit_index]), $sampled(limit_hi[read_limit_index]));

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && offset == BEQ_REG_LIMIT_FLAGS |-> (prdata[BEQ_COEFS-1:0] & clamp_flags) == clamp_flags)
  else $error("beq: LIMIT_FLAGS read 0x%08h without the bits 0x%04h of commit clamps", prdata, $sampled(clamp_flags));

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && offset == BEQ_REG_IRQ_STATUS && clamp_irq |-> prdata[BEQ_IRQ_LIMIT])
  else $error("beq: IRQ_STATUS read 0x%08h without LIMIT after a commit clamp", prdata);

  // INTERRUPT
  // irq after edge m + 1 is the OR of IRQ_STATUS and IRQ_ENABLE after edge m.
  logic [BEQ_IRQS-1:0] irq_enable_before;

  always @(posedge rx_clk or negedge rst_n)
    if (!rst_n) irq_enable_before <= '0;
    else irq_enable_before <= irq_enable;

  assert property (@(posedge rx_clk) disable iff (!rst_n) irq_enable_before == '0 |-> !irq)
  else $error("beq: irq high with IRQ_ENABLE 0 at the edge before");

  // MODE IN USE
  logic mode_in_use;
  int   switch_left;  // edges of the running switch still to come

  wire  switch_now = switch_left == 0 && mode_register != mode_in_use;
  wire  steady_dfe = !switch_now && switch_left == 0 && mode_in_use == BEQ_MODE_DFE;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_in_use <= MLSD != 0;
      switch_left <= 0;
    end else if (switch_now) begin
      mode_in_use <= mode_register;
      switch_left <= mode_register == BEQ_MODE_MLSD ? SWITCH_TO_MLSD_LAST : SWITCH_TO_DFE_LAST;
    end else if (switch_left > 0) begin
      switch_left <= switch_left - 1;
    end
  end

  // MONITOR WINDOWS
  // The monitor takes word n at edge n + 10. A window word may load the
  // monitors from then to its last result edge, DISAGREE at n + 44.
  logic [BEQ_LAT_MON-1:0] valid_history;
  logic [31:0]            mon_count;
  logic                   mon_enable_before;
  int                     mon_left;

  wire  [31:0]            mon_period = 32'd1 << (period_log2 > win_log2 ? period_log2 : win_log2);
  wire                    mon_take = mon_enable && valid_history[BEQ_LAT_MON-1];
  wire                    window_word_now = mon_take && (mon_count & (mon_period - 1)) < (32'd1 << win_log2);

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history     <= '0;
      mon_count         <= '0;
      mon_enable_before <= 1'b0;
      mon_left          <= 0;
    end else begin
      valid_history     <= {valid_history[BEQ_LAT_MON-2:0], adc_valid};
      mon_enable_before <= mon_enable;
      if (!mon_enable) mon_count <= '0;
      else if (mon_take) mon_count <= mon_count + 1;
      if (window_word_now) mon_left <= MON_TAIL;
      else if (mon_left > 0) mon_left <= mon_left - 1;
    end
  end

  // GATED GROUPS
  // Each enable is judged by its value before the edge at which it loads.
  logic [1:0] thr_enable_before;

  always @(posedge rx_clk or negedge rst_n)
    if (!rst_n) thr_enable_before <= 2'b11;
    else thr_enable_before <= {thr_enable_before[0], thr_enable};

  wire adapt_allowed = adapt_word_now || |adapt_history[BEQ_LAT_UPDATE-1:0] || commit_now || coef_reset_now;
  wire mon_allowed = window_word_now || mon_left > 0 || mon_enable != mon_enable_before ||
      adapt_history[BEQ_LAT_UPDATE] || commit_before;
  wire thr_allowed = thr_enable || |thr_enable_before;

  assert property (@(posedge rx_clk) disable iff (!rst_n) steady_dfe |-> !beq_gate_mlsd)
  else $error("beq: MLSD enable high in DFE mode outside a switch");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !adapt_allowed |-> !beq_gate_adapt)
  else $error("beq: adaptation enable high 12 edges after the last adaptation word, without a commit");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !mon_allowed |-> !beq_gate_mon)
  else $error("beq: monitor enable high outside a window and its results");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !thr_allowed |-> !beq_gate_thr)
  else $error("beq: threshold enable high with THR_EN cleared");

  // POWER COUNTS
  // Read by the tests: cycles of each condition and how many of them had the
  // group's enable high.
  longint dfe_cycles = 0;
  longint dfe_mlsd_on = 0;
  longint adapt_idle_cycles = 0;
  longint adapt_idle_on = 0;
  longint mon_idle_cycles = 0;
  longint mon_idle_on = 0;
  longint thr_off_cycles = 0;
  longint thr_off_on = 0;

  always @(posedge rx_clk) begin
    if (rst_n) begin
      if (steady_dfe) begin
        dfe_cycles <= dfe_cycles + 1;
        if (beq_gate_mlsd) dfe_mlsd_on <= dfe_mlsd_on + 1;
      end
      if (!adapt_allowed) begin
        adapt_idle_cycles <= adapt_idle_cycles + 1;
        if (beq_gate_adapt) adapt_idle_on <= adapt_idle_on + 1;
      end
      if (!mon_allowed) begin
        mon_idle_cycles <= mon_idle_cycles + 1;
        if (beq_gate_mon) mon_idle_on <= mon_idle_on + 1;
      end
      if (!thr_allowed) begin
        thr_off_cycles <= thr_off_cycles + 1;
        if (beq_gate_thr) thr_off_on <= thr_off_on + 1;
      end
    end
  end

  // DROP COUNTER
  logic [31:0] drop_count;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) drop_count <= '0;
    else if (write_done && offset == BEQ_REG_DROP_COUNT) drop_count <= {31'd0, beq_out_drop_word};
    else if (beq_out_drop_word && drop_count != '1) drop_count <= drop_count + 1;
  end

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && offset == BEQ_REG_DROP_COUNT |-> prdata == drop_count)
  else $error("beq: DROP_COUNT read %0d, expected %0d", prdata, drop_count);

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && offset == BEQ_REG_STATUS |->
      prdata == {30'd0, beq_out_switch_busy, beq_out_mode_in_use})
  else $error("beq: STATUS read 0x%08h", prdata);

  // MODE SWITCH
  assert property (@(posedge rx_clk) disable iff (!rst_n)
      beq_out_mode_in_use == BEQ_MODE_DFE && !beq_out_switch_busy |-> !beq_out_mlsd_enable)
  else $error("beq: MLSD enabled in DFE mode outside a switch");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      !beq_out_switch_busy && beq_reg_mode_request != beq_out_mode_in_use |=>
      beq_out_switch_busy && beq_out_mode_in_use == $past(beq_reg_mode_request))
  else $error("beq: no switch started at the edge after the request");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      $rose(beq_out_mode_in_use) |-> ##(BEQ_SWITCH_FILL) !pcs_valid [* BEQ_LAT_GAP])
  else $error("beq: data valid high inside the switch to the MLSD");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      beq_out_drop_word |=> beq_out_mode_in_use == BEQ_MODE_DFE && beq_out_switch_busy)
  else $error("beq: word dropped outside a switch to the DFE");

  if (MLSD == 0) begin : g_no_mlsd
    assert property (@(posedge rx_clk) disable iff (!rst_n) !beq_reg_mode_request &&
        !beq_out_mode_in_use && !beq_out_mlsd_enable && !beq_out_switch_busy && !beq_out_drop_word)
    else $error("beq: MLSD mode state in a build without the MLSD");
  end

  // WORD ACCOUNTING
  // After each edge the counts cover the data port, the dropped words and the
  // DFE port up to the previous edge. Every word that passed the DFE port is
  // delivered or dropped within the MLSD latency, never twice, and exactly on
  // time once the mode is steady. The DFE count is delayed in registers that
  // reset with the block, so that a reset in mid-traffic starts the counts
  // afresh.
  logic [31:0] dfe_words;
  logic [31:0] pcs_words;
  logic [31:0] dropped_words;
  logic        drop_seen;
  logic [31:0] dfe_words_delay[MLSD_LAG+1];
  logic        steady_dfe_out;
  logic        steady_mlsd_out;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_words       <= '0;
      pcs_words       <= '0;
      dropped_words   <= '0;
      drop_seen       <= 1'b0;
      steady_dfe_out  <= 1'b0;
      steady_mlsd_out <= 1'b0;
      for (int d = 0; d <= MLSD_LAG; d++) dfe_words_delay[d] <= '0;
    end else begin
      dfe_words       <= dfe_words + dfe_valid;
      pcs_words       <= pcs_words + pcs_valid;
      drop_seen       <= beq_out_drop_word;
      dropped_words   <= dropped_words + drop_seen;
      steady_dfe_out  <= beq_out_mode_in_use == BEQ_MODE_DFE && !beq_out_switch_busy;
      steady_mlsd_out <= beq_out_mode_in_use == BEQ_MODE_MLSD && !beq_out_switch_busy;
      dfe_words_delay[1] <= dfe_words;
      for (int d = 2; d <= MLSD_LAG; d++) dfe_words_delay[d] <= dfe_words_delay[d-1];
    end
  end

  wire [31:0] out_words = pcs_words + dropped_words;

  assert property (@(posedge rx_clk) disable iff (!rst_n) out_words <= dfe_words_delay[1])
  else $error("beq: data port ahead of the DFE port (repeated word)");

  assert property (@(posedge rx_clk) disable iff (!rst_n) out_words >= dfe_words_delay[MLSD_LAG])
  else $error("beq: a word neither delivered nor dropped (lost word)");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      steady_dfe_out |-> out_words == dfe_words_delay[1])
  else $error("beq: DFE mode word count %0d, expected %0d", out_words, dfe_words_delay[1]);

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      steady_mlsd_out |-> out_words == dfe_words_delay[MLSD_LAG])
  else $error("beq: MLSD mode word count %0d, expected %0d", out_words, dfe_words_delay[MLSD_LAG]);

endmodule
