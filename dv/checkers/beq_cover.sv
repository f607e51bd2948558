module beq_cover #(
    parameter LANES    = 112,
    parameter MLSD     = 1,
    parameter FFE_POST = 5,
    parameter COEF_W   = 10
) (
    input wire                          rx_clk,
    input wire                          rx_rst_n,
    input wire                          rst_n,
    input wire                          adc_valid,
    input wire                          adapt_freeze,
    input wire                          dfe_valid,
    input wire                          pcs_valid,
    input wire                          psel,
    input wire                          penable,
    input wire                          pwrite,
    input wire [11:0]                   paddr,
    input wire [31:0]                   pwdata,
    input wire                          pready,
    input wire                          irq,
    input wire                          thr_enable,
    input wire                          adapt_enable,
    input wire [FFE_POST+4:0]           mask,
    input wire [FFE_POST+4:0]           load,
    input wire                          coef_reset,
    input wire [COEF_W*(FFE_POST+5)-1:0]  limit_lower,
    input wire [COEF_W*(FFE_POST+5)-1:0]  limit_upper,
    input wire [COEF_W*(FFE_POST+5)-1:0]  coef,
    input wire [FFE_POST+4:0]           clamp,
    input wire                          update,
    input wire                          boundary,
    input wire                          adapting,
    input wire                          slow_gear,
    input wire                          mon_enable,
    input wire [3:0]                    win_log2,
    input wire [3:0]                    period_log2,
    input wire [31:0]                   mse,
    input wire [31:0]                   mse_threshold,
    input wire [15:0]                   windows,
    input wire                          mon_gate,
    input wire [2:0]                    irq_status,
    input wire                          mode_in_use,
    input wire                          switch_busy,
    input wire                          drop_word
);

  `include "beq_defs.vh"
  `include "beq_regs.vh"

  localparam int NTAPS = FFE_POST + BEQ_FFE_PRE + 1;
  localparam int NCOEF = NTAPS + 2;  // taps, then L, then h1

  // COEFFICIENTS IN THEIR OWN FORMATS
  // Internal vectors hold L and h1 right after the last tap, where the
  // registers number them 11 and 12.

  function automatic int slot_value(logic [COEF_W*NCOEF-1:0] word, int slot);
    logic [COEF_W-1:0] field = word[COEF_W*slot+:COEF_W];
    if (slot == NTAPS) return int'(field[BEQ_LEVEL_W-1:0]);
    if (slot == NTAPS + 1) return int'($signed(field[BEQ_H1_W-1:0]));
    return int'($signed(field));
  endfunction

  function automatic int register_index(int slot);
    if (slot == NTAPS) return BEQ_COEF_L;
    if (slot == NTAPS + 1) return BEQ_COEF_H1;
    return slot;
  endfunction

  function automatic int slot_of(int index);
    if (index == BEQ_COEF_L) return NTAPS;
    if (index == BEQ_COEF_H1) return NTAPS + 1;
    if (index < NTAPS && index != BEQ_FFE_PRE) return index;
    return -1;
  endfunction

  // Upper limit field of a LIMIT write, in the coefficient's format
  function automatic int upper_field(logic [31:0] data, int slot);
    if (slot == NTAPS) return int'(data[BEQ_LIMIT_UPPER_LSB+:BEQ_LEVEL_W]);
    if (slot == NTAPS + 1) return int'($signed(data[BEQ_LIMIT_UPPER_LSB+:BEQ_H1_W]));
    return int'($signed(data[BEQ_LIMIT_UPPER_LSB+:COEF_W]));
  endfunction

  // BUS WRITES

  wire        write = psel && penable && pready && pwrite;
  wire [11:0] offset = {paddr[11:2], 2'b00};
  wire        write_mode = write && offset == BEQ_REG_MODE;
  wire        write_limit = write && offset >= BEQ_REG_LIMIT0 && offset < BEQ_REG_LIMIT0 + 12'(4 * BEQ_COEFS);
  wire        commit = |load;

  int limit_slot;
  bit limit_below_live;
  bit h1_at_limit;

  always_comb begin
    limit_slot = slot_of(int'(offset - BEQ_REG_LIMIT0) / 4);
    limit_below_live = write_limit && limit_slot >= 0 &&
        upper_field(pwdata, limit_slot) < slot_value(coef, limit_slot);
    h1_at_limit = slot_value(coef, NTAPS + 1) == slot_value(limit_upper, NTAPS + 1) ||
        slot_value(coef, NTAPS + 1) == slot_value(limit_lower, NTAPS + 1);
  end

  // HISTORY

  logic rst_q = 1'b0;
  logic valid_q = 1'b0;
  logic seen_valid = 1'b0;
  logic traffic_q = 1'b0;
  logic adapted = 1'b0;
  logic mode_q = 1'b0;
  logic slow_q = 1'b0;
  logic mon_enable_q = 1'b0;
  logic commit_q = 1'b0;
  logic irq_q = 1'b0;
  logic [2:0] irq_status_q = '0;
  logic [15:0] windows_q = '0;

  always @(posedge rx_clk) begin
    rst_q <= rst_n;
    traffic_q <= rst_n && adc_valid && dfe_valid;
    if (!rst_n) begin
      valid_q <= 1'b0;
      seen_valid <= 1'b0;
      adapted <= 1'b0;
    end else begin
      valid_q <= adc_valid;
      seen_valid <= seen_valid || adc_valid;
      adapted <= adapted || adapting;
    end
    mode_q <= mode_in_use;
    slow_q <= slow_gear;
    mon_enable_q <= mon_enable;
    commit_q <= rst_n && commit;
    irq_q <= irq;
    irq_status_q <= irq_status;
    windows_q <= windows;
  end

  wire running = rst_n && rst_q;
  wire gap_end = rst_n && seen_valid && !valid_q && adc_valid;
  wire window_done = running && windows != windows_q;

  // MODES AND SWITCHES

  c_mode_dfe : cover property (@(posedge rx_clk) rst_n && pcs_valid && !mode_in_use && !switch_busy);
  c_mode_mlsd : cover property (@(posedge rx_clk) rst_n && pcs_valid && mode_in_use && !switch_busy);
  c_switch_to_mlsd : cover property (@(posedge rx_clk) running && mode_in_use && !mode_q);
  c_switch_to_dfe : cover property (@(posedge rx_clk) running && !mode_in_use && mode_q);
  c_mode_write_in_switch : cover property (@(posedge rx_clk) rst_n && write_mode && switch_busy);
  c_word_dropped : cover property (@(posedge rx_clk) rst_n && drop_word);

  // SAMPLE-VALID GAPS

  c_gap_dfe : cover property (@(posedge rx_clk) gap_end && !mode_in_use && !switch_busy);
  c_gap_mlsd : cover property (@(posedge rx_clk) gap_end && mode_in_use && !switch_busy);
  c_gap_in_switch : cover property (@(posedge rx_clk) gap_end && switch_busy);
  c_gap_adapting : cover property (@(posedge rx_clk) gap_end && adapting);

  // COMMITS

  c_commit_adapting : cover property (@(posedge rx_clk) rst_n && commit && adapting);
  c_commit_frozen : cover property (@(posedge rx_clk) rst_n && commit && adapt_enable && adapt_freeze);
  c_commit_update : cover property (@(posedge rx_clk) rst_n && commit && update && !boundary);
  c_commit_boundary : cover property (@(posedge rx_clk) rst_n && commit_q && boundary);
  c_coef_reset_adapting : cover property (@(posedge rx_clk) rst_n && coef_reset && adapting);

  // LIMITS

  c_limit_below_live : cover property (@(posedge rx_clk) rst_n && limit_below_live);
  c_h1_held_by_limit : cover property (@(posedge rx_clk) rst_n && update && !mask[NTAPS+1] && h1_at_limit);

  // One bin for each side of each adapted coefficient of the default build,
  // numbered 2c + 1 at the upper limit and 2c at the lower one, c being the
  // register index. Taps past c(+5) are built only with FFE_POST above 5 and
  // have no bins. Verilator 5.052 stops with an internal fault on a bin value
  // computed from a parameter, so the values are written out.
  covergroup clamp_cg with function sample(int side);
    side_point : coverpoint side {
      bins c_m2_lower = {0};
      bins c_m2_upper = {1};
      bins c_m1_lower = {2};
      bins c_m1_upper = {3};
      bins c_p1_lower = {6};
      bins c_p1_upper = {7};
      bins c_p2_lower = {8};
      bins c_p2_upper = {9};
      bins c_p3_lower = {10};
      bins c_p3_upper = {11};
      bins c_p4_lower = {12};
      bins c_p4_upper = {13};
      bins c_p5_lower = {14};
      bins c_p5_upper = {15};
      bins level_lower = {22};
      bins level_upper = {23};
      bins h1_lower = {24};
      bins h1_upper = {25};
    }
  endgroup

  clamp_cg clamp_cov = new();

  // A clamp flag rises one edge after its clamp. The side is known where the
  // active value stands at a limit by then, after an update that was also a
  // boundary or after a commit.
  always @(posedge rx_clk)
    if (rst_n)
      for (int slot = 0; slot < NCOEF; slot++)
        if (clamp[slot] && slot != BEQ_FFE_PRE) begin
          if (slot_value(coef, slot) == slot_value(limit_upper, slot)) clamp_cov.sample(2 * register_index(slot) + 1);
          if (slot_value(coef, slot) == slot_value(limit_lower, slot)) clamp_cov.sample(2 * register_index(slot));
        end

  // FREEZE AND GEARS

  c_freeze_port : cover property (@(posedge rx_clk) rst_n && adc_valid && adapt_enable && adapt_freeze);
  c_freeze_register : cover property (@(posedge rx_clk) rst_n && adc_valid && adapted && !adapt_enable);
  c_freeze_mask : cover property (@(posedge rx_clk) rst_n && adapting && (|mask));
  c_gear_fast : cover property (@(posedge rx_clk) rst_n && adapting && !slow_gear);
  c_gear_slow : cover property (@(posedge rx_clk) rst_n && adapting && slow_gear);
  c_gear_to_slow : cover property (@(posedge rx_clk) running && slow_gear && !slow_q);
  c_gear_restart : cover property (@(posedge rx_clk) running && !slow_gear && slow_q);

  // INTERRUPTS

  c_irq_settled_raised : cover property (@(posedge rx_clk) running && irq_status[BEQ_IRQ_SETTLED] &&
      !irq_status_q[BEQ_IRQ_SETTLED]);
  c_irq_settled_cleared : cover property (@(posedge rx_clk) running && !irq_status[BEQ_IRQ_SETTLED] &&
      irq_status_q[BEQ_IRQ_SETTLED]);
  c_irq_limit_raised : cover property (@(posedge rx_clk) running && irq_status[BEQ_IRQ_LIMIT] &&
      !irq_status_q[BEQ_IRQ_LIMIT]);
  c_irq_limit_cleared : cover property (@(posedge rx_clk) running && !irq_status[BEQ_IRQ_LIMIT] &&
      irq_status_q[BEQ_IRQ_LIMIT]);
  c_irq_mse_raised : cover property (@(posedge rx_clk) running && irq_status[BEQ_IRQ_MSE] &&
      !irq_status_q[BEQ_IRQ_MSE]);
  c_irq_mse_cleared : cover property (@(posedge rx_clk) running && !irq_status[BEQ_IRQ_MSE] &&
      irq_status_q[BEQ_IRQ_MSE]);
  c_irq_line_raised : cover property (@(posedge rx_clk) running && irq && !irq_q);
  c_irq_line_cleared : cover property (@(posedge rx_clk) running && !irq && irq_q);

  // MONITOR WINDOWS

  c_window_back_to_back : cover property (@(posedge rx_clk) window_done && period_log2 <= win_log2);
  c_window_spaced : cover property (@(posedge rx_clk) window_done && period_log2 > win_log2);
  c_window_cut : cover property (@(posedge rx_clk) running && !mon_enable && mon_enable_q && mon_gate);
  c_mse_above : cover property (@(posedge rx_clk) window_done && mse > mse_threshold);
  c_mse_not_above : cover property (@(posedge rx_clk) window_done && mse <= mse_threshold);

  // THRESHOLD COMPARE

  c_thr_on : cover property (@(posedge rx_clk) rst_n && dfe_valid && thr_enable);
  c_thr_off : cover property (@(posedge rx_clk) rst_n && dfe_valid && !thr_enable);

  // RESET UNDER TRAFFIC

  c_reset_traffic : cover property (@(posedge rx_clk) !rx_rst_n && traffic_q);

endmodule
