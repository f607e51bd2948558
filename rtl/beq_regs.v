// APB3 registers: decode, control, monitor results, interrupts and the drop counter.
module beq_regs #(
    parameter integer LANES    = 112,
    parameter integer MLSD     = 1,
    parameter integer FFE_POST = 5,
    parameter integer NTAPS    = FFE_POST + 3,
    parameter integer NCOEF    = NTAPS + 2
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    thr_enable,
    mode_request,
    adapt_enable,
    u_log2,
    mu_fast,
    mu_slow,
    fast_sets,
    gear_restart,
    mask,
    limit_lower,
    limit_upper,
    next_lower,
    next_upper,
    commit,
    load,
    load_value,
    coef_reset,
    mon_enable,
    win_log2,
    period_log2,
    mse_threshold,
    settle_sets,
    coef,
    clamp,
    adapting,
    slow_gear,
    mse,
    disagree,
    windows,
    settled,
    settled_event,
    mse_event,
    mode_in_use,
    switch_busy,
    drop_word
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  `include "beq_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COEFS_W = BEQ_COEF_W * NCOEF;

  input wire clk;
  input wire rst_n;

  // APB3
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BEQ_APB_ADDR_W-1:0] paddr;  // byte address, bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BEQ_APB_DATA_W-1:0] pwdata;
  output wire [BEQ_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output reg irq;

  // datapath control
  output wire thr_enable;
  output wire mode_request;

  // adaptation control
  output wire adapt_enable;
  output wire [BEQ_U_LOG2_W-1:0] u_log2;
  output wire [BEQ_MU_W-1:0] mu_fast;
  output wire [BEQ_MU_W-1:0] mu_slow;
  output wire [BEQ_FAST_W-1:0] fast_sets;
  output wire gear_restart;  // ADAPT_GEAR write at this edge
  output wire [NCOEF-1:0] mask;
  output wire [COEFS_W-1:0] limit_lower;  // limits in force
  output wire [COEFS_W-1:0] limit_upper;
  output wire [COEFS_W-1:0] next_lower;  // limits in force after a commit at this edge
  output wire [COEFS_W-1:0] next_upper;
  output wire commit;  // commit or coefficient reset at this edge
  output wire [NCOEF-1:0] load;
  output wire [COEFS_W-1:0] load_value;
  output wire coef_reset;

  // monitor control
  output wire mon_enable;
  output wire [BEQ_WIN_W-1:0] win_log2;
  output wire [BEQ_WIN_W-1:0] period_log2;
  output wire [BEQ_MSE_W-1:0] mse_threshold;
  output wire [BEQ_SETTLE_W-1:0] settle_sets;

  // adaptation status
  input wire [COEFS_W-1:0] coef;
  input wire [NCOEF-1:0] clamp;
  input wire adapting;
  input wire slow_gear;

  // monitor status
  input wire [BEQ_MSE_W-1:0] mse;
  input wire [BEQ_MSE_W-1:0] disagree;
  input wire [BEQ_WINDOWS_W-1:0] windows;
  input wire settled;
  input wire settled_event;
  input wire mse_event;

  // output select status
  input wire mode_in_use;
  input wire switch_busy;
  input wire drop_word;

  localparam integer WORD_ADDR_W = BEQ_APB_ADDR_W - 2;
  localparam integer MAP_WORDS = 64;  // offsets 0x000 to 0x0FC
  localparam integer MAP_SEL_W = 6;
  localparam integer DATA_W = BEQ_APB_DATA_W;

  // WORD ADDRESSES
  localparam [MAP_SEL_W-1:0] A_ID = BEQ_REG_ID[7:2];
  localparam [MAP_SEL_W-1:0] A_BUILD = BEQ_REG_BUILD[7:2];
  localparam [MAP_SEL_W-1:0] A_CTRL = BEQ_REG_CTRL[7:2];
  localparam [MAP_SEL_W-1:0] A_MODE = BEQ_REG_MODE[7:2];
  localparam [MAP_SEL_W-1:0] A_STATUS = BEQ_REG_STATUS[7:2];
  localparam [MAP_SEL_W-1:0] A_DROP_COUNT = BEQ_REG_DROP_COUNT[7:2];
  localparam [MAP_SEL_W-1:0] A_COMMIT = BEQ_REG_COMMIT[7:2];
  localparam [MAP_SEL_W-1:0] A_ADAPT_CTRL = BEQ_REG_ADAPT_CTRL[7:2];
  localparam [MAP_SEL_W-1:0] A_ADAPT_GEAR = BEQ_REG_ADAPT_GEAR[7:2];
  localparam [MAP_SEL_W-1:0] A_ADAPT_MASK = BEQ_REG_ADAPT_MASK[7:2];
  localparam [MAP_SEL_W-1:0] A_ADAPT_STATUS = BEQ_REG_ADAPT_STATUS[7:2];
  localparam [MAP_SEL_W-1:0] A_LIMIT_FLAGS = BEQ_REG_LIMIT_FLAGS[7:2];
  localparam [MAP_SEL_W-1:0] A_SETTLE_CTRL = BEQ_REG_SETTLE_CTRL[7:2];
  localparam [MAP_SEL_W-1:0] A_MON_CTRL = BEQ_REG_MON_CTRL[7:2];
  localparam [MAP_SEL_W-1:0] A_TAP0 = BEQ_REG_TAP0[7:2];
  localparam [MAP_SEL_W-1:0] A_LEVEL = BEQ_REG_LEVEL[7:2];
  localparam [MAP_SEL_W-1:0] A_H1 = BEQ_REG_H1[7:2];
  localparam [MAP_SEL_W-1:0] A_IRQ_STATUS = BEQ_REG_IRQ_STATUS[7:2];
  localparam [MAP_SEL_W-1:0] A_IRQ_ENABLE = BEQ_REG_IRQ_ENABLE[7:2];
  localparam [MAP_SEL_W-1:0] A_MSE = BEQ_REG_MSE[7:2];
  localparam [MAP_SEL_W-1:0] A_DISAGREE = BEQ_REG_DISAGREE[7:2];
  localparam [MAP_SEL_W-1:0] A_MSE_THR = BEQ_REG_MSE_THR[7:2];
  localparam [MAP_SEL_W-1:0] A_MON_STATUS = BEQ_REG_MON_STATUS[7:2];
  localparam [MAP_SEL_W-1:0] A_LIMIT0 = BEQ_REG_LIMIT0[7:2];

  // BUILD REPORT AND RESET VALUES
  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [3:0] BUILD_POST = FFE_POST[3:0];
  localparam [0:0] BUILD_MLSD = (MLSD != 0);
  localparam [3:0] BUILD_TAPS = NTAPS[3:0];
  localparam [31:0] BUILD_VALUE = {12'd0, BUILD_TAPS, 3'd0, BUILD_MLSD, BUILD_POST, BUILD_LANES};
  localparam [0:0] MODE_RESET = (MLSD != 0) ? BEQ_MODE_MLSD : BEQ_MODE_DFE;
  localparam [BEQ_MU_W-1:0] MU_FAST_RESET = BEQ_GEAR_RESET[BEQ_GEAR_FAST_LSB+:BEQ_MU_W];
  localparam [BEQ_MU_W-1:0] MU_SLOW_RESET = BEQ_GEAR_RESET[BEQ_GEAR_SLOW_LSB+:BEQ_MU_W];
  localparam [BEQ_FAST_W-1:0] FAST_SETS_RESET = BEQ_GEAR_RESET[BEQ_GEAR_SETS_LSB+:BEQ_FAST_W];

  localparam [MAP_WORDS-1:0] ONE = {{(MAP_WORDS - 1) {1'b0}}, 1'b1};
  localparam [MAP_WORDS-1:0] TAP_WORDS = {{(MAP_WORDS - BEQ_MAX_TAPS) {1'b0}}, {BEQ_MAX_TAPS{1'b1}}};
  localparam [MAP_WORDS-1:0] LIMIT_WORDS = {{(MAP_WORDS - BEQ_COEFS) {1'b0}}, {BEQ_COEFS{1'b1}}};
  localparam [MAP_WORDS-1:0] MAPPED_WORDS = (ONE << A_ID) | (ONE << A_BUILD) | (ONE << A_CTRL) |
      (ONE << A_MODE) | (ONE << A_STATUS) | (ONE << A_DROP_COUNT) | (ONE << A_COMMIT) |
      (ONE << A_ADAPT_CTRL) | (ONE << A_ADAPT_GEAR) | (ONE << A_ADAPT_MASK) |
      (ONE << A_ADAPT_STATUS) | (ONE << A_LIMIT_FLAGS) | (ONE << A_SETTLE_CTRL) |
      (ONE << A_MON_CTRL) | (TAP_WORDS << A_TAP0) | (ONE << A_LEVEL) | (ONE << A_H1) |
      (ONE << A_IRQ_STATUS) | (ONE << A_IRQ_ENABLE) | (ONE << A_MSE) | (ONE << A_DISAGREE) |
      (ONE << A_MSE_THR) | (ONE << A_MON_STATUS) | (LIMIT_WORDS << A_LIMIT0);
  localparam [MAP_WORDS-1:0] READ_ONLY_WORDS = (ONE << A_ID) | (ONE << A_BUILD) |
      (ONE << A_STATUS) | (ONE << A_ADAPT_STATUS) | (ONE << A_MSE) | (ONE << A_DISAGREE) |
      (ONE << A_MON_STATUS);

  // APB ACCESS
  // PREADY is the synchronized reset, so it is low from the reset edge on and
  // high from the first cycle the logic runs.
  assign pready = rst_n;

  // SETUP PHASE DECODE
  // A commit with nothing written is dropped here, so commit_q marks a
  // commit that loads something. No write completes between the setup and
  // access phases, so the written flags cannot change in between.
  // Address, direction and data hold from the setup phase, so the decode, the
  // error and the write and commit qualifiers are registered at every edge
  // and read only in the cycle after a setup phase. They take no enable, so
  // that PSEL and PENABLE stay out of their paths, and no reset, so that a
  // transfer held across a reset still completes in the first cycle out of
  // it.
  wire                 coef_written;
  wire [MAP_WORDS-1:0] word_hot_next;
  wire                 mapped_next;
  wire                 read_only_next;
  wire                 refused_next;
  wire                 error_next;
  wire                 write_next;

  assign word_hot_next = (paddr[BEQ_APB_ADDR_W-1:MAP_SEL_W+2] == {(WORD_ADDR_W - MAP_SEL_W) {1'b0}}) ?
      (ONE << paddr[MAP_SEL_W+1:2]) : {MAP_WORDS{1'b0}};
  assign mapped_next = |(word_hot_next & MAPPED_WORDS);
  assign read_only_next = |(word_hot_next & READ_ONLY_WORDS);
  assign refused_next = (MLSD == 0) & word_hot_next[A_MODE] & pwdata[0];
  assign error_next = ~mapped_next | (pwrite & (read_only_next | refused_next));
  assign write_next = pwrite & ~error_next;

  reg [MAP_WORDS-1:0] word_hot_q;
  reg                 error_q;
  reg                 write_q;
  reg                 commit_q;
  reg                 coef_reset_q;

  always @(posedge clk) begin
    word_hot_q   <= word_hot_next;
    error_q      <= error_next;
    write_q      <= write_next;
    commit_q     <= write_next & word_hot_next[A_COMMIT] & pwdata[BEQ_COMMIT_GO] & coef_written;
    coef_reset_q <= write_next & word_hot_next[A_COMMIT] & pwdata[BEQ_COMMIT_RESET];
  end

  // COMPLETION AHEAD OF THE ACCESS PHASE
  // Under APB3 a transfer that is pending at one edge completes at the next
  // one outside reset, so every write strobe, PRDATA and PSLVERR are taken
  // from this flop and the setup decode alone. PSEL and PENABLE then reach
  // only this flop, because they arrive late in the cycle and would otherwise
  // drive the enables of every register and shadow.
  reg armed_q;

  always @(posedge clk) begin
    armed_q <= psel & ~(penable & pready);
  end

  wire complete = armed_q & pready;

  // WRITE STROBES
  wire write_ok;
  wire write_ctrl;
  wire write_mode;
  wire write_drop;
  wire write_adapt_ctrl;
  wire write_gear;
  wire write_settle;
  wire write_mon_ctrl;
  wire write_irq_status;
  wire write_irq_enable;
  wire write_mse_thr;

  assign write_ok = complete & write_q;
  assign write_ctrl = write_ok & word_hot_q[A_CTRL];
  assign write_mode = write_ok & word_hot_q[A_MODE];
  assign write_drop = write_ok & word_hot_q[A_DROP_COUNT];
  assign write_adapt_ctrl = write_ok & word_hot_q[A_ADAPT_CTRL];
  assign write_gear = write_ok & word_hot_q[A_ADAPT_GEAR];
  assign write_settle = write_ok & word_hot_q[A_SETTLE_CTRL];
  assign write_mon_ctrl = write_ok & word_hot_q[A_MON_CTRL];
  assign write_irq_status = write_ok & word_hot_q[A_IRQ_STATUS];
  assign write_irq_enable = write_ok & word_hot_q[A_IRQ_ENABLE];
  assign write_mse_thr = write_ok & word_hot_q[A_MSE_THR];

  // CONTROL AND MODE
  reg thr_enable_q;
  reg mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_enable_q <= 1'b1;
      mode_q       <= MODE_RESET;
    end else begin
      if (write_ctrl) begin
        thr_enable_q <= pwdata[BEQ_CTRL_THR_EN];
      end
      if (write_mode) begin
        mode_q <= pwdata[0];
      end
    end
  end

  // DROP COUNTER
  // A write clears the count, and a word dropped at the same edge is counted
  // after the clear.
  reg  [DATA_W-1:0] drop_count_q;
  wire              drop_count_full;

  assign drop_count_full = &drop_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= {DATA_W{1'b0}};
    end else if (write_drop) begin
      drop_count_q <= {{(DATA_W - 1) {1'b0}}, drop_word};
    end else if (drop_word && !drop_count_full) begin
      drop_count_q <= drop_count_q + 1'b1;
    end
  end

  // ADAPTATION CONTROL
  reg                    adapt_enable_q;
  reg [BEQ_U_LOG2_W-1:0] u_log2_q;
  reg [    BEQ_MU_W-1:0] mu_fast_q;
  reg [    BEQ_MU_W-1:0] mu_slow_q;
  reg [  BEQ_FAST_W-1:0] fast_sets_q;
  reg [BEQ_SETTLE_W-1:0] settle_sets_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_enable_q <= 1'b0;
      u_log2_q       <= {BEQ_U_LOG2_W{1'b0}};
      mu_fast_q      <= MU_FAST_RESET;
      mu_slow_q      <= MU_SLOW_RESET;
      fast_sets_q    <= FAST_SETS_RESET;
      settle_sets_q  <= BEQ_SETTLE_RESET;
    end else begin
      if (write_adapt_ctrl) begin
        adapt_enable_q <= pwdata[BEQ_ADAPT_EN];
        u_log2_q       <= pwdata[BEQ_ADAPT_U_LSB+:BEQ_U_LOG2_W];
      end
      if (write_gear) begin
        mu_fast_q   <= pwdata[BEQ_GEAR_FAST_LSB+:BEQ_MU_W];
        mu_slow_q   <= pwdata[BEQ_GEAR_SLOW_LSB+:BEQ_MU_W];
        fast_sets_q <= pwdata[BEQ_GEAR_SETS_LSB+:BEQ_FAST_W];
      end
      if (write_settle) begin
        settle_sets_q <= pwdata[BEQ_SETTLE_W-1:0];
      end
    end
  end

  // MONITOR CONTROL
  reg                 mon_enable_q;
  reg [BEQ_WIN_W-1:0] win_log2_q;
  reg [BEQ_WIN_W-1:0] period_log2_q;
  reg [BEQ_MSE_W-1:0] mse_threshold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_enable_q    <= 1'b0;
      win_log2_q      <= BEQ_MON_WIN_RESET;
      period_log2_q   <= BEQ_MON_PERIOD_RESET;
      mse_threshold_q <= BEQ_MSE_THR_RESET;
    end else begin
      if (write_mon_ctrl) begin
        mon_enable_q  <= pwdata[BEQ_MON_EN];
        win_log2_q    <= pwdata[BEQ_MON_WIN_LSB+:BEQ_WIN_W];
        period_log2_q <= pwdata[BEQ_MON_PERIOD_LSB+:BEQ_WIN_W];
      end
      if (write_mse_thr) begin
        mse_threshold_q <= pwdata[BEQ_MSE_W-1:0];
      end
    end
  end

  // INTERRUPTS
  // Each status bit is set by its event one edge after the event's pulse
  // starts. A write of 1 clears it, and an event at the same edge wins.
  reg  [BEQ_IRQS-1:0] irq_status_q;
  reg  [BEQ_IRQS-1:0] irq_enable_q;
  wire [BEQ_IRQS-1:0] irq_events;
  wire [BEQ_IRQS-1:0] irq_clear;

  assign irq_events[BEQ_IRQ_SETTLED] = settled_event;
  assign irq_events[BEQ_IRQ_LIMIT] = |clamp;
  assign irq_events[BEQ_IRQ_MSE] = mse_event;
  assign irq_clear = {BEQ_IRQS{write_irq_status}} & pwdata[BEQ_IRQS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {BEQ_IRQS{1'b0}};
      irq_enable_q <= {BEQ_IRQS{1'b0}};
      irq          <= 1'b0;
    end else begin
      irq_status_q <= irq_events | (irq_status_q & ~irq_clear);
      if (write_irq_enable) begin
        irq_enable_q <= pwdata[BEQ_IRQS-1:0];
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // COEFFICIENT REGISTERS
  wire [DATA_W-1:0] coef_read_data;

  beq_regs_coef #(
      .NTAPS(NTAPS),
      .NCOEF(NCOEF)
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .complete   (complete),
      .write      (write_ok),
      .pwdata     (pwdata),
      .tap_hot    (word_hot_q[A_TAP0+:BEQ_MAX_TAPS]),
      .level_hot  (word_hot_q[A_LEVEL]),
      .h1_hot     (word_hot_q[A_H1]),
      .mask_hot   (word_hot_q[A_ADAPT_MASK]),
      .flags_hot  (word_hot_q[A_LIMIT_FLAGS]),
      .limit_hot  (word_hot_q[A_LIMIT0+:BEQ_COEFS]),
      .commit     (commit_q),
      .coef_reset (coef_reset_q),
      .coef       (coef),
      .clamp      (clamp),
      .written    (coef_written),
      .mask       (mask),
      .limit_lower(limit_lower),
      .limit_upper(limit_upper),
      .next_lower (next_lower),
      .next_upper (next_upper),
      .load       (load),
      .load_value (load_value),
      .read_data  (coef_read_data)
  );

  // READ MUX
  reg [DATA_W-1:0] read_data;

  always @(*) begin
    read_data = coef_read_data;
    read_data = read_data | ({DATA_W{word_hot_q[A_ID]}} & BEQ_ID_VALUE);
    read_data = read_data | ({DATA_W{word_hot_q[A_BUILD]}} & BUILD_VALUE);
    read_data = read_data | ({DATA_W{word_hot_q[A_CTRL]}} & {31'd0, thr_enable_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_MODE]}} & {31'd0, mode_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_STATUS]}} & {30'd0, switch_busy, mode_in_use});
    read_data = read_data | ({DATA_W{word_hot_q[A_DROP_COUNT]}} & drop_count_q);
    read_data = read_data | ({DATA_W{word_hot_q[A_ADAPT_CTRL]}} & {25'd0, u_log2_q, 3'd0, adapt_enable_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_ADAPT_GEAR]}} & {fast_sets_q, 8'd0, mu_slow_q, mu_fast_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_ADAPT_STATUS]}} & {29'd0, settled, slow_gear, adapting});
    read_data = read_data | ({DATA_W{word_hot_q[A_SETTLE_CTRL]}} & {16'd0, settle_sets_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_MON_CTRL]}} & {16'd0, period_log2_q, win_log2_q, 7'd0, mon_enable_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_IRQ_STATUS]}} & {29'd0, irq_status_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_IRQ_ENABLE]}} & {29'd0, irq_enable_q});
    read_data = read_data | ({DATA_W{word_hot_q[A_MSE]}} & mse);
    read_data = read_data | ({DATA_W{word_hot_q[A_DISAGREE]}} & disagree);
    read_data = read_data | ({DATA_W{word_hot_q[A_MSE_THR]}} & mse_threshold_q);
    read_data = read_data | ({DATA_W{word_hot_q[A_MON_STATUS]}} & {16'd0, windows});
  end

  // PRDATA and PSLVERR take the access phase from the pending-transfer flop,
  // not from PSEL and PENABLE, so that no path runs from an input port
  // straight to an output port. Such a path would be timed for hold with the
  // inputs' slow-corner minimum delay and fall short at the fast corner.
  assign prdata = complete ? read_data : {DATA_W{1'b0}};
  assign pslverr = complete & error_q;

  // OUTPUTS
  assign thr_enable = thr_enable_q;
  assign mode_request = mode_q;
  assign adapt_enable = adapt_enable_q;
  assign u_log2 = u_log2_q;
  assign mu_fast = mu_fast_q;
  assign mu_slow = mu_slow_q;
  assign fast_sets = fast_sets_q;
  assign gear_restart = write_gear;
  assign coef_reset = complete & coef_reset_q;
  assign commit = complete & (commit_q | coef_reset_q);
  assign mon_enable = mon_enable_q;
  assign win_log2 = win_log2_q;
  assign period_log2 = period_log2_q;
  assign mse_threshold = mse_threshold_q;
  assign settle_sets = settle_sets_q;

endmodule
