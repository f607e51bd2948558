// APB3 access and decode, configuration registers and the read mux.
module blt_regs_config #(
    parameter BG_MONITOR = 1,
    parameter CM2_SEARCH = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    // APB3
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 11:0] paddr,               // byte address, bits [1:0] ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    // accepted write
    output wire         write_ok,
    output wire [  9:0] word,
    // control and configuration
    output wire         ctrl_start,
    output wire         ctrl_restart,
    output wire         ctrl_stop,
    output wire         cfg_auto,
    output wire         cfg_climb_en,
    output wire         cfg_fault_en,
    output wire         cfg_bg_en,
    output wire [  3:0] cfg_max_restarts,
    output wire [ 15:0] cfg_train_timeout,
    output wire [ 15:0] cfg_lock_timeout,
    output wire [ 15:0] cfg_req_timeout,
    output wire [  3:0] cfg_req_retries,
    output wire [  7:0] cfg_hold_min,
    output wire [  7:0] cfg_blind_slots,
    output wire [  7:0] cfg_wait_slots,
    output wire [ 15:0] cfg_done_timeout,
    output wire [ 15:0] cfg_fault_slots,
    output wire [  3:0] cfg_lock_good,
    output wire [  3:0] cfg_loss_bad,
    output wire [ 15:0] cfg_fallback_slots,
    output wire [ 27:0] cfg_tap_min,
    output wire [ 27:0] cfg_tap_max,
    output wire [  8:0] cfg_sum_max,
    output wire [111:0] cfg_presets,
    output wire [ 27:0] cfg_recovery,
    output wire [  4:0] cfg_exp_n,
    output wire [  1:0] cfg_dwell_scale,
    output wire [  7:0] cfg_settle,
    output wire [ 13:0] cfg_lane_mask,
    output wire [  7:0] cfg_win_budget,
    output wire [  9:0] cfg_hs_budget,
    // status registers
    input  wire [  7:0] irq_status,
    input  wire [  7:0] irq_enable,
    input  wire [  5:0] sw_request,
    input  wire         sw_busy,
    input  wire [  2:0] sw_result,
    input  wire         sw_go_ok,
    input  wire         eye_start_ok,
    input  wire [127:0] cnt_value,
    input  wire [ 31:0] rx_fields,
    input  wire [  6:0] bg_threshold,
    input  wire [ 15:0] bg_interval,
    input  wire [ 31:0] bg_height,
    // unit status
    input  wire [  2:0] sup_state,
    input  wire [  2:0] sup_last_cause,
    input  wire [  7:0] sup_restart_count,
    input  wire         sup_partner_ready,
    input  wire         sup_local_ready,
    input  wire         dfr_locked,
    input  wire         tx_ready,
    input  wire         tx_mission,
    input  wire [ 27:0] rsp_coef,
    input  wire         rsp_coef_valid,
    input  wire [  7:0] rsp_tap_status,
    input  wire [ 15:0] req_tx_req_field,
    input  wire         req_busy,
    input  wire         eye_busy,
    input  wire [ 23:0] eye_heights,
    input  wire [  7:0] eye_min_height,
    input  wire [  1:0] eye_worst_eye,
    input  wire [ 23:0] eye_closed_fig,
    input  wire [ 41:0] eye_edges,
    input  wire         hcl_busy,
    input  wire [  1:0] hcl_best_preset,
    input  wire [  1:0] hcl_reason,
    input  wire [  7:0] hcl_final_min,
    input  wire [  3:0] hcl_lock_mask,
    input  wire [ 23:0] hcl_offsets,
    input  wire [  7:0] hcl_windows,
    input  wire [ 15:0] hcl_handshakes
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_frame.vh"
  `include "blt_states.vh"
  `include "blt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = 16;
  localparam integer WORD_ADDR_W = APB_ADDR_W - 2;
  localparam integer MAP_WORDS = 64;  // offsets 0x000 to 0x0FC

  // WORD ADDRESSES
  localparam [WORD_ADDR_W-1:0] A_ID = REG_ID[11:2];
  localparam [WORD_ADDR_W-1:0] A_BUILD = REG_BUILD[11:2];
  localparam [WORD_ADDR_W-1:0] A_CTRL = REG_CTRL[11:2];
  localparam [WORD_ADDR_W-1:0] A_STATUS = REG_STATUS[11:2];
  localparam [WORD_ADDR_W-1:0] A_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam [WORD_ADDR_W-1:0] A_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam [WORD_ADDR_W-1:0] A_RESTART_CFG = REG_RESTART_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_TRAIN_TIMER = REG_TRAIN_TIMER[11:2];
  localparam [WORD_ADDR_W-1:0] A_LOCK_TIMER = REG_LOCK_TIMER[11:2];
  localparam [WORD_ADDR_W-1:0] A_REQ_TIMER = REG_REQ_TIMER[11:2];
  localparam [WORD_ADDR_W-1:0] A_HOLD_CFG = REG_HOLD_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_DONE_TIMER = REG_DONE_TIMER[11:2];
  localparam [WORD_ADDR_W-1:0] A_FAULT_TIMER = REG_FAULT_TIMER[11:2];
  localparam [WORD_ADDR_W-1:0] A_LOCK_CFG = REG_LOCK_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_FALLBACK_CFG = REG_FALLBACK_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_TAP_LIMIT0 = REG_TAP_LIMIT0[11:2];
  localparam [WORD_ADDR_W-1:0] A_TAP_LIMIT1 = REG_TAP_LIMIT0[11:2] + 1;
  localparam [WORD_ADDR_W-1:0] A_TAP_LIMIT2 = REG_TAP_LIMIT0[11:2] + 2;
  localparam [WORD_ADDR_W-1:0] A_TAP_LIMIT3 = REG_TAP_LIMIT0[11:2] + 3;
  localparam [WORD_ADDR_W-1:0] A_SUM_LIMIT = REG_SUM_LIMIT[11:2];
  localparam [WORD_ADDR_W-1:0] A_RECOVERY_PRESET = REG_RECOVERY_PRESET[11:2];
  localparam [WORD_ADDR_W-1:0] A_PRESET0 = REG_PRESET0[11:2];
  localparam [WORD_ADDR_W-1:0] A_PRESET1 = REG_PRESET0[11:2] + 1;
  localparam [WORD_ADDR_W-1:0] A_PRESET2 = REG_PRESET0[11:2] + 2;
  localparam [WORD_ADDR_W-1:0] A_PRESET3 = REG_PRESET0[11:2] + 3;
  localparam [WORD_ADDR_W-1:0] A_LOCAL_COEF = REG_LOCAL_COEF[11:2];
  localparam [WORD_ADDR_W-1:0] A_LOCAL_STS = REG_LOCAL_STS[11:2];
  localparam [WORD_ADDR_W-1:0] A_RX_FIELDS = REG_RX_FIELDS[11:2];
  localparam [WORD_ADDR_W-1:0] A_TX_FIELDS = REG_TX_FIELDS[11:2];
  localparam [WORD_ADDR_W-1:0] A_SW_REQ = REG_SW_REQ[11:2];
  localparam [WORD_ADDR_W-1:0] A_SW_RESULT = REG_SW_RESULT[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_CFG = REG_EYE_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_MASK = REG_EYE_MASK[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_CMD = REG_EYE_CMD[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_HEIGHT = REG_EYE_HEIGHT[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_CLOSED = REG_EYE_CLOSED[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_EDGE0 = REG_EYE_EDGE0[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_EDGE1 = REG_EYE_EDGE0[11:2] + 1;
  localparam [WORD_ADDR_W-1:0] A_EYE_EDGE2 = REG_EYE_EDGE0[11:2] + 2;
  localparam [WORD_ADDR_W-1:0] A_HCL_CFG = REG_HCL_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_HCL_RESULT = REG_HCL_RESULT[11:2];
  localparam [WORD_ADDR_W-1:0] A_HCL_OFFSET = REG_HCL_OFFSET[11:2];
  localparam [WORD_ADDR_W-1:0] A_HCL_COUNT = REG_HCL_COUNT[11:2];
  localparam [WORD_ADDR_W-1:0] A_BG_CFG = REG_BG_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_BG_HEIGHT = REG_BG_HEIGHT[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_HSHAKE = REG_CNT_HSHAKE[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_WINDOW = REG_CNT_WINDOW[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_CRC = REG_CNT_CRC[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_LOSS = REG_CNT_LOSS[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_TIMEOUT = REG_CNT_TIMEOUT[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_RETRY = REG_CNT_RETRY[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_RESTART = REG_CNT_RESTART[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_FALLBACK = REG_CNT_FALLBACK[11:2];

  // RESET VALUES
  localparam [3:0] BUILD_WORDS = FRAME_WORDS[3:0];
  localparam [3:0] BUILD_COEF_W = COEF_W[3:0];
  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [0:0] BUILD_CM2 = (CM2_SEARCH != 0);
  localparam [0:0] BUILD_BG = (BG_MONITOR != 0);
  localparam [31:0] BUILD_VALUE = {
    8'd0, BUILD_WORDS, BUILD_COEF_W, BUILD_LANES, 6'd0, BUILD_CM2, BUILD_BG
  };
  localparam [COEF_BUS_W-1:0] TAP_MIN_INIT = {
    CP1_MIN_INIT, C0_MIN_INIT, CM1_MIN_INIT, CM2_MIN_INIT
  };
  localparam [COEF_BUS_W-1:0] TAP_MAX_INIT = {
    CP1_MAX_INIT, C0_MAX_INIT, CM1_MAX_INIT, CM2_MAX_INIT
  };
  localparam [PRESETS*COEF_BUS_W-1:0] PRESETS_INIT = {
    PRESET3_INIT, PRESET2_INIT, PRESET1_INIT, PRESET0_INIT
  };

  // APB ACCESS
  // PREADY is the synchronized reset itself, so it is low from the moment the
  // reset asserts and high from the first cycle the logic runs.
  wire                   access;
  wire                   write;

  // ADDRESS REGISTER
  // The word address and its one-hot decode are taken at every edge of a
  // transfer that does not complete there, the setup edge included. The read
  // mux, errors and write enables then start from flops in the access phase,
  // so no path runs from PADDR to PRDATA, PSLVERR or a register. These flops
  // have no reset so that they keep sampling a transfer held across a reset,
  // which then completes in the first cycle out of reset. Every access is
  // preceded by such a sample, so no access reads their initial value.
  reg  [WORD_ADDR_W-1:0] word_q;
  reg  [  MAP_WORDS-1:0] word_hot_q;  // one select per word of the map

  always @(posedge clk) begin
    if (psel && !(penable && pready)) begin
      word_q <= paddr[APB_ADDR_W-1:2];
      word_hot_q <= (paddr[APB_ADDR_W-1:8] == 4'd0) ? ({{(MAP_WORDS - 1) {1'b0}}, 1'b1} << paddr[7:2]) :
          {MAP_WORDS{1'b0}};
    end
  end

  assign word   = word_q;

  assign pready = rst_n;
  assign access = psel & penable & pready;
  assign write  = access & pwrite;

  // CONFIGURATION REGISTERS
  reg                           auto_q;
  reg                           climb_en_q;
  reg                           fault_en_q;
  reg                           bg_en_q;
  reg                           ctrl_start_q;
  reg                           ctrl_restart_q;
  reg                           ctrl_stop_q;
  reg  [                   3:0] max_restarts_q;
  reg  [                  15:0] train_timeout_q;
  reg  [                  15:0] lock_timeout_q;
  reg  [                  15:0] req_timeout_q;
  reg  [                   3:0] req_retries_q;
  reg  [                   7:0] hold_min_q;
  reg  [                   7:0] blind_slots_q;
  reg  [                   7:0] wait_slots_q;
  reg  [                  15:0] done_timeout_q;
  reg  [                  15:0] fault_slots_q;
  reg  [                   3:0] lock_good_q;
  reg  [                   3:0] loss_bad_q;
  reg  [                  15:0] fallback_slots_q;
  reg  [        COEF_BUS_W-1:0] tap_min_q;
  reg  [        COEF_BUS_W-1:0] tap_max_q;
  reg  [             SUM_W-1:0] sum_max_q;
  reg  [PRESETS*COEF_BUS_W-1:0] presets_q;
  reg  [        COEF_BUS_W-1:0] recovery_q;
  reg  [                   4:0] exp_n_q;
  reg  [                   1:0] dwell_scale_q;
  reg  [                   7:0] settle_q;
  reg  [        EYE_GROUPS-1:0] lane_mask_q;
  reg  [                   7:0] win_budget_q;
  reg  [                   9:0] hs_budget_q;

  wire                          wr_ctrl;

  assign wr_ctrl = write_ok & (word == A_CTRL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_q           <= 1'b0;
      climb_en_q       <= 1'b1;
      fault_en_q       <= 1'b0;
      bg_en_q          <= 1'b0;
      ctrl_start_q     <= 1'b0;
      ctrl_restart_q   <= 1'b0;
      ctrl_stop_q      <= 1'b0;
      max_restarts_q   <= 4'd8;
      train_timeout_q  <= 16'd64;
      lock_timeout_q   <= 16'd256;
      req_timeout_q    <= 16'd32;
      req_retries_q    <= 4'd3;
      hold_min_q       <= 8'd8;
      blind_slots_q    <= 8'd8;
      wait_slots_q     <= 8'd16;
      done_timeout_q   <= 16'd4096;
      fault_slots_q    <= 16'd16;
      lock_good_q      <= 4'd3;
      loss_bad_q       <= 4'd4;
      fallback_slots_q <= FALLBACK_SLOTS_INIT;
      tap_min_q        <= TAP_MIN_INIT;
      tap_max_q        <= TAP_MAX_INIT;
      sum_max_q        <= SUM_MAX_INIT;
      presets_q        <= PRESETS_INIT;
      recovery_q       <= RECOVERY_PRESET_INIT;
      exp_n_q          <= 5'd10;
      dwell_scale_q    <= 2'd0;
      settle_q         <= 8'd16;
      lane_mask_q      <= {EYE_GROUPS{1'b1}};
      win_budget_q     <= 8'd80;
      hs_budget_q      <= 10'd250;
    end else begin
      ctrl_stop_q    <= wr_ctrl & pwdata[CTRL_STOP];
      ctrl_restart_q <= wr_ctrl & pwdata[CTRL_RESTART] & ~pwdata[CTRL_STOP];
      ctrl_start_q   <= wr_ctrl & pwdata[CTRL_START] & ~pwdata[CTRL_RESTART] & ~pwdata[CTRL_STOP];

      if (wr_ctrl) begin
        auto_q     <= pwdata[CTRL_AUTO];
        climb_en_q <= pwdata[CTRL_CLIMB_EN];
        fault_en_q <= pwdata[CTRL_FAULT_EN];
        bg_en_q    <= pwdata[CTRL_BG_EN] & (BG_MONITOR != 0);
      end

      if (write_ok) begin
        case (word)
          A_RESTART_CFG:     max_restarts_q <= pwdata[3:0];
          A_TRAIN_TIMER:     train_timeout_q <= pwdata[15:0];
          A_LOCK_TIMER:      lock_timeout_q <= pwdata[15:0];
          A_REQ_TIMER: begin
            req_timeout_q <= pwdata[15:0];
            req_retries_q <= pwdata[19:16];
          end
          A_HOLD_CFG: begin
            hold_min_q    <= pwdata[7:0];
            blind_slots_q <= pwdata[15:8];
            wait_slots_q  <= pwdata[23:16];
          end
          A_DONE_TIMER:      done_timeout_q <= pwdata[15:0];
          A_FAULT_TIMER:     fault_slots_q <= pwdata[15:0];
          A_LOCK_CFG: begin
            lock_good_q <= pwdata[3:0];
            loss_bad_q  <= pwdata[7:4];
          end
          A_FALLBACK_CFG:    fallback_slots_q <= pwdata[15:0];
          A_TAP_LIMIT0: begin
            tap_min_q[TAP_CM2*COEF_W+:COEF_W] <= pwdata[6:0];
            tap_max_q[TAP_CM2*COEF_W+:COEF_W] <= pwdata[14:8];
          end
          A_TAP_LIMIT1: begin
            tap_min_q[TAP_CM1*COEF_W+:COEF_W] <= pwdata[6:0];
            tap_max_q[TAP_CM1*COEF_W+:COEF_W] <= pwdata[14:8];
          end
          A_TAP_LIMIT2: begin
            tap_min_q[TAP_C0*COEF_W+:COEF_W] <= pwdata[6:0];
            tap_max_q[TAP_C0*COEF_W+:COEF_W] <= pwdata[14:8];
          end
          A_TAP_LIMIT3: begin
            tap_min_q[TAP_CP1*COEF_W+:COEF_W] <= pwdata[6:0];
            tap_max_q[TAP_CP1*COEF_W+:COEF_W] <= pwdata[14:8];
          end
          A_SUM_LIMIT:       sum_max_q <= pwdata[SUM_W-1:0];
          A_PRESET0:         presets_q[0*COEF_BUS_W+:COEF_BUS_W] <= unpack_coef(pwdata);
          A_PRESET1:         presets_q[1*COEF_BUS_W+:COEF_BUS_W] <= unpack_coef(pwdata);
          A_PRESET2:         presets_q[2*COEF_BUS_W+:COEF_BUS_W] <= unpack_coef(pwdata);
          A_PRESET3:         presets_q[3*COEF_BUS_W+:COEF_BUS_W] <= unpack_coef(pwdata);
          A_RECOVERY_PRESET: recovery_q <= unpack_coef(pwdata);
          A_EYE_CFG: begin
            exp_n_q       <= pwdata[4:0];
            dwell_scale_q <= pwdata[9:8];
            settle_q      <= pwdata[23:16];
          end
          A_EYE_MASK:        lane_mask_q <= pwdata[EYE_GROUPS-1:0];
          A_HCL_CFG: begin
            win_budget_q <= pwdata[7:0];
            hs_budget_q  <= pwdata[17:8];
          end
          default: begin
          end
        endcase
      end
    end
  end

  // COEFFICIENT PACKING
  // Registers hold a coefficient per byte and the units take 7-bit fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function [COEF_BUS_W-1:0] unpack_coef;
    input [31:0] data;
    begin
      unpack_coef = {data[30:24], data[22:16], data[14:8], data[6:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] pack_coef;
    input [COEF_BUS_W-1:0] coef;
    begin
      pack_coef = {
        1'b0,
        coef[TAP_CP1*COEF_W+:COEF_W],
        1'b0,
        coef[TAP_C0*COEF_W+:COEF_W],
        1'b0,
        coef[TAP_CM1*COEF_W+:COEF_W],
        1'b0,
        coef[TAP_CM2*COEF_W+:COEF_W]
      };
    end
  endfunction

  function [31:0] pack_limit;
    input [COEF_W-1:0] minimum;
    input [COEF_W-1:0] maximum;
    begin
      pack_limit = {17'd0, maximum, 1'b0, minimum};
    end
  endfunction

  function [7:0] sign_extend;
    input [EYE_CODE_W-1:0] code;
    begin
      sign_extend = {code[EYE_CODE_W-1], code};
    end
  endfunction


  // READ MUX
  // Every mapped word is listed with its read value and whether a write is
  // refused. Registers of a left-out feature stay mapped, read 0 and take
  // writes without an error.
  reg  [31:0] read_data;
  wire        mapped;
  wire        read_only;
  wire [15:0] status_low;
  wire [23:0] hcl_offsets_built;

  assign status_low = {
    rsp_coef_valid,
    hcl_busy,
    eye_busy,
    req_busy,
    tx_mission,
    tx_ready,
    sup_partner_ready,
    dfr_locked,
    1'b0,
    sup_last_cause,
    1'b0,
    sup_state
  };
  assign hcl_offsets_built = {hcl_offsets[23:8], (CM2_SEARCH != 0) ? hcl_offsets[7:0] : 8'd0};

  // Every mapped word is ORed in under its one-hot select, so the mux is one
  // AND-OR tree behind the select flops.
  function [31:0] pick;
    input select;
    input [31:0] value;
    begin
      pick = {32{select}} & value;
    end
  endfunction

  // Map attributes, one bit per word
  // A Verilog function takes at least one input, which this one does not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function [MAP_WORDS-1:0] mapped_words;
    input build_bg;
    begin
      mapped_words = {MAP_WORDS{1'b0}};
      mapped_words[A_ID[5:0]] = 1'b1;
      mapped_words[A_BUILD[5:0]] = 1'b1;
      mapped_words[A_CTRL[5:0]] = 1'b1;
      mapped_words[A_STATUS[5:0]] = 1'b1;
      mapped_words[A_IRQ_STATUS[5:0]] = 1'b1;
      mapped_words[A_IRQ_ENABLE[5:0]] = 1'b1;
      mapped_words[A_RESTART_CFG[5:0]] = 1'b1;
      mapped_words[A_TRAIN_TIMER[5:0]] = 1'b1;
      mapped_words[A_LOCK_TIMER[5:0]] = 1'b1;
      mapped_words[A_REQ_TIMER[5:0]] = 1'b1;
      mapped_words[A_HOLD_CFG[5:0]] = 1'b1;
      mapped_words[A_DONE_TIMER[5:0]] = 1'b1;
      mapped_words[A_FAULT_TIMER[5:0]] = 1'b1;
      mapped_words[A_LOCK_CFG[5:0]] = 1'b1;
      mapped_words[A_FALLBACK_CFG[5:0]] = 1'b1;
      mapped_words[A_TAP_LIMIT0[5:0]] = 1'b1;
      mapped_words[A_TAP_LIMIT1[5:0]] = 1'b1;
      mapped_words[A_TAP_LIMIT2[5:0]] = 1'b1;
      mapped_words[A_TAP_LIMIT3[5:0]] = 1'b1;
      mapped_words[A_SUM_LIMIT[5:0]] = 1'b1;
      mapped_words[A_RECOVERY_PRESET[5:0]] = 1'b1;
      mapped_words[A_PRESET0[5:0]] = 1'b1;
      mapped_words[A_PRESET1[5:0]] = 1'b1;
      mapped_words[A_PRESET2[5:0]] = 1'b1;
      mapped_words[A_PRESET3[5:0]] = 1'b1;
      mapped_words[A_LOCAL_COEF[5:0]] = 1'b1;
      mapped_words[A_LOCAL_STS[5:0]] = 1'b1;
      mapped_words[A_RX_FIELDS[5:0]] = 1'b1;
      mapped_words[A_TX_FIELDS[5:0]] = 1'b1;
      mapped_words[A_SW_REQ[5:0]] = 1'b1;
      mapped_words[A_SW_RESULT[5:0]] = 1'b1;
      mapped_words[A_EYE_CFG[5:0]] = 1'b1;
      mapped_words[A_EYE_MASK[5:0]] = 1'b1;
      mapped_words[A_EYE_CMD[5:0]] = 1'b1;
      mapped_words[A_EYE_HEIGHT[5:0]] = 1'b1;
      mapped_words[A_EYE_CLOSED[5:0]] = 1'b1;
      mapped_words[A_EYE_EDGE0[5:0]] = 1'b1;
      mapped_words[A_EYE_EDGE1[5:0]] = 1'b1;
      mapped_words[A_EYE_EDGE2[5:0]] = 1'b1;
      mapped_words[A_HCL_CFG[5:0]] = 1'b1;
      mapped_words[A_HCL_RESULT[5:0]] = 1'b1;
      mapped_words[A_HCL_OFFSET[5:0]] = 1'b1;
      mapped_words[A_HCL_COUNT[5:0]] = 1'b1;
      mapped_words[A_BG_CFG[5:0]] = 1'b1;
      mapped_words[A_BG_HEIGHT[5:0]] = 1'b1;
      mapped_words[A_CNT_HSHAKE[5:0]] = 1'b1;
      mapped_words[A_CNT_WINDOW[5:0]] = 1'b1;
      mapped_words[A_CNT_CRC[5:0]] = 1'b1;
      mapped_words[A_CNT_LOSS[5:0]] = 1'b1;
      mapped_words[A_CNT_TIMEOUT[5:0]] = 1'b1;
      mapped_words[A_CNT_RETRY[5:0]] = 1'b1;
      mapped_words[A_CNT_RESTART[5:0]] = 1'b1;
      mapped_words[A_CNT_FALLBACK[5:0]] = 1'b1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [MAP_WORDS-1:0] read_only_words;
    input build_bg;
    begin
      read_only_words = {MAP_WORDS{1'b0}};
      read_only_words[A_ID[5:0]] = 1'b1;
      read_only_words[A_BUILD[5:0]] = 1'b1;
      read_only_words[A_STATUS[5:0]] = 1'b1;
      read_only_words[A_LOCAL_COEF[5:0]] = 1'b1;
      read_only_words[A_LOCAL_STS[5:0]] = 1'b1;
      read_only_words[A_RX_FIELDS[5:0]] = 1'b1;
      read_only_words[A_TX_FIELDS[5:0]] = 1'b1;
      read_only_words[A_SW_RESULT[5:0]] = 1'b1;
      read_only_words[A_EYE_HEIGHT[5:0]] = 1'b1;
      read_only_words[A_EYE_CLOSED[5:0]] = 1'b1;
      read_only_words[A_EYE_EDGE0[5:0]] = 1'b1;
      read_only_words[A_EYE_EDGE1[5:0]] = 1'b1;
      read_only_words[A_EYE_EDGE2[5:0]] = 1'b1;
      read_only_words[A_HCL_RESULT[5:0]] = 1'b1;
      read_only_words[A_HCL_OFFSET[5:0]] = 1'b1;
      read_only_words[A_HCL_COUNT[5:0]] = 1'b1;
      read_only_words[A_BG_HEIGHT[5:0]] = build_bg;
    end
  endfunction

  localparam [MAP_WORDS-1:0] MAPPED_WORDS = mapped_words(BUILD_BG);
  localparam [MAP_WORDS-1:0] READ_ONLY_WORDS = read_only_words(BUILD_BG);

  always @(*) begin
    read_data = 32'd0;
    read_data = read_data | pick(word_hot_q[A_ID[5:0]], BLT_ID_VALUE);
    read_data = read_data | pick(word_hot_q[A_BUILD[5:0]], BUILD_VALUE);
    read_data = read_data |
        pick(word_hot_q[A_CTRL[5:0]], {25'd0, bg_en_q, fault_en_q, climb_en_q, auto_q, 3'd0});
    read_data = read_data | pick(word_hot_q[A_STATUS[5:0]], {8'd0, sup_restart_count, status_low});
    read_data = read_data | pick(word_hot_q[A_IRQ_STATUS[5:0]], {24'd0, irq_status});
    read_data = read_data | pick(word_hot_q[A_IRQ_ENABLE[5:0]], {24'd0, irq_enable});
    read_data = read_data | pick(word_hot_q[A_RESTART_CFG[5:0]], {28'd0, max_restarts_q});
    read_data = read_data | pick(word_hot_q[A_TRAIN_TIMER[5:0]], {16'd0, train_timeout_q});
    read_data = read_data | pick(word_hot_q[A_LOCK_TIMER[5:0]], {16'd0, lock_timeout_q});
    read_data = read_data |
        pick(word_hot_q[A_REQ_TIMER[5:0]], {12'd0, req_retries_q, req_timeout_q});
    read_data = read_data |
        pick(word_hot_q[A_HOLD_CFG[5:0]], {8'd0, wait_slots_q, blind_slots_q, hold_min_q});
    read_data = read_data | pick(word_hot_q[A_DONE_TIMER[5:0]], {16'd0, done_timeout_q});
    read_data = read_data | pick(word_hot_q[A_FAULT_TIMER[5:0]], {16'd0, fault_slots_q});
    read_data = read_data | pick(word_hot_q[A_LOCK_CFG[5:0]], {24'd0, loss_bad_q, lock_good_q});
    read_data = read_data | pick(word_hot_q[A_FALLBACK_CFG[5:0]], {16'd0, fallback_slots_q});
    read_data = read_data | pick(
      word_hot_q[A_TAP_LIMIT0[5:0]],
      pack_limit(
        tap_min_q[TAP_CM2*COEF_W+:COEF_W], tap_max_q[TAP_CM2*COEF_W+:COEF_W])
    );
    read_data = read_data | pick(
      word_hot_q[A_TAP_LIMIT1[5:0]],
      pack_limit(
        tap_min_q[TAP_CM1*COEF_W+:COEF_W], tap_max_q[TAP_CM1*COEF_W+:COEF_W])
    );
    read_data = read_data | pick(
      word_hot_q[A_TAP_LIMIT2[5:0]],
      pack_limit(
        tap_min_q[TAP_C0*COEF_W+:COEF_W], tap_max_q[TAP_C0*COEF_W+:COEF_W])
    );
    read_data = read_data | pick(
      word_hot_q[A_TAP_LIMIT3[5:0]],
      pack_limit(
        tap_min_q[TAP_CP1*COEF_W+:COEF_W], tap_max_q[TAP_CP1*COEF_W+:COEF_W])
    );
    read_data = read_data | pick(word_hot_q[A_SUM_LIMIT[5:0]], {23'd0, sum_max_q});
    read_data = read_data | pick(word_hot_q[A_RECOVERY_PRESET[5:0]], pack_coef(recovery_q));
    read_data = read_data |
        pick(word_hot_q[A_PRESET0[5:0]], pack_coef(presets_q[0*COEF_BUS_W+:COEF_BUS_W]));
    read_data = read_data |
        pick(word_hot_q[A_PRESET1[5:0]], pack_coef(presets_q[1*COEF_BUS_W+:COEF_BUS_W]));
    read_data = read_data |
        pick(word_hot_q[A_PRESET2[5:0]], pack_coef(presets_q[2*COEF_BUS_W+:COEF_BUS_W]));
    read_data = read_data |
        pick(word_hot_q[A_PRESET3[5:0]], pack_coef(presets_q[3*COEF_BUS_W+:COEF_BUS_W]));
    read_data = read_data | pick(word_hot_q[A_LOCAL_COEF[5:0]], (pack_coef(rsp_coef)));
    read_data = read_data |
        pick(word_hot_q[A_LOCAL_STS[5:0]], {23'd0, rsp_coef_valid, rsp_tap_status});
    read_data = read_data | pick(word_hot_q[A_RX_FIELDS[5:0]], rx_fields);
    read_data = read_data | pick(word_hot_q[A_TX_FIELDS[5:0]],
                                 {7'd0, sup_local_ready, rsp_tap_status, req_tx_req_field});
    read_data = read_data | pick(word_hot_q[A_SW_REQ[5:0]], {26'd0, sw_request});
    read_data = read_data | pick(word_hot_q[A_SW_RESULT[5:0]], {23'd0, sw_busy, 5'd0, sw_result});
    read_data = read_data |
        pick(word_hot_q[A_EYE_CFG[5:0]], {8'd0, settle_q, 6'd0, dwell_scale_q, 3'd0, exp_n_q});
    read_data = read_data | pick(word_hot_q[A_EYE_MASK[5:0]], {18'd0, lane_mask_q});
    read_data = read_data | pick(word_hot_q[A_EYE_HEIGHT[5:0]], {eye_min_height, eye_heights});
    read_data = read_data |
        pick(word_hot_q[A_EYE_CLOSED[5:0]], {6'd0, eye_worst_eye, eye_closed_fig});
    read_data = read_data | pick(
      word_hot_q[A_EYE_EDGE0[5:0]],
      {16'd0, sign_extend(
        eye_edges[13:7]
      ), sign_extend(
        eye_edges[6:0])}
    );
    read_data = read_data | pick(
      word_hot_q[A_EYE_EDGE1[5:0]],
      {16'd0, sign_extend(
        eye_edges[27:21]
      ), sign_extend(
        eye_edges[20:14])}
    );
    read_data = read_data | pick(
      word_hot_q[A_EYE_EDGE2[5:0]],
      {16'd0, sign_extend(
        eye_edges[41:35]
      ), sign_extend(
        eye_edges[34:28])}
    );
    read_data = read_data | pick(word_hot_q[A_HCL_CFG[5:0]], {14'd0, hs_budget_q, win_budget_q});
    read_data = read_data | pick(
      word_hot_q[A_HCL_RESULT[5:0]],
      {12'd0, hcl_lock_mask, hcl_final_min, 4'd0, hcl_reason, hcl_best_preset}
    );
    read_data = read_data | pick(word_hot_q[A_HCL_OFFSET[5:0]], {8'd0, hcl_offsets_built});
    read_data = read_data | pick(word_hot_q[A_HCL_COUNT[5:0]], {8'd0, hcl_handshakes, hcl_windows});
    read_data = read_data | pick(word_hot_q[A_BG_CFG[5:0]], {bg_interval, 9'd0, bg_threshold});
    read_data = read_data | pick(word_hot_q[A_BG_HEIGHT[5:0]], bg_height);
    read_data = read_data | pick(word_hot_q[A_CNT_HSHAKE[5:0]], {16'd0, cnt_value[0*CNT_W+:CNT_W]});
    read_data = read_data | pick(word_hot_q[A_CNT_WINDOW[5:0]], {16'd0, cnt_value[1*CNT_W+:CNT_W]});
    read_data = read_data | pick(word_hot_q[A_CNT_CRC[5:0]], {16'd0, cnt_value[2*CNT_W+:CNT_W]});
    read_data = read_data | pick(word_hot_q[A_CNT_LOSS[5:0]], {16'd0, cnt_value[3*CNT_W+:CNT_W]});
    read_data = read_data |
        pick(word_hot_q[A_CNT_TIMEOUT[5:0]], {16'd0, cnt_value[4*CNT_W+:CNT_W]});
    read_data = read_data | pick(word_hot_q[A_CNT_RETRY[5:0]], {16'd0, cnt_value[5*CNT_W+:CNT_W]});
    read_data = read_data |
        pick(word_hot_q[A_CNT_RESTART[5:0]], {16'd0, cnt_value[6*CNT_W+:CNT_W]});
    read_data = read_data |
        pick(word_hot_q[A_CNT_FALLBACK[5:0]], {16'd0, cnt_value[7*CNT_W+:CNT_W]});
  end

  assign mapped    = |(word_hot_q & MAPPED_WORDS);
  assign read_only = |(word_hot_q & READ_ONLY_WORDS);



  // ERRORS
  wire refused;
  wire error;

  assign refused = pwrite & (
      (word_hot_q[A_SW_REQ[5:0]] & pwdata[31] & ~sw_go_ok) |
      (word_hot_q[A_EYE_CMD[5:0]] & pwdata[0] & ~eye_start_ok));
  assign error = ~mapped | (pwrite & read_only) | refused;
  assign write_ok = write & ~error;

  assign prdata = access ? read_data : 32'd0;
  assign pslverr = access & error;

  // CONFIGURATION OUTPUTS
  assign ctrl_start = ctrl_start_q;
  assign ctrl_restart = ctrl_restart_q;
  assign ctrl_stop = ctrl_stop_q;
  assign cfg_auto = auto_q;
  assign cfg_climb_en = climb_en_q;
  assign cfg_fault_en = fault_en_q;
  assign cfg_bg_en = bg_en_q;
  assign cfg_max_restarts = max_restarts_q;
  assign cfg_train_timeout = train_timeout_q;
  assign cfg_lock_timeout = lock_timeout_q;
  assign cfg_req_timeout = req_timeout_q;
  assign cfg_req_retries = req_retries_q;
  assign cfg_hold_min = hold_min_q;
  assign cfg_blind_slots = blind_slots_q;
  assign cfg_wait_slots = wait_slots_q;
  assign cfg_done_timeout = done_timeout_q;
  assign cfg_fault_slots = fault_slots_q;
  assign cfg_lock_good = lock_good_q;
  assign cfg_loss_bad = loss_bad_q;
  assign cfg_fallback_slots = fallback_slots_q;
  assign cfg_tap_min = tap_min_q;
  assign cfg_tap_max = tap_max_q;
  assign cfg_sum_max = sum_max_q;
  assign cfg_presets = presets_q;
  assign cfg_recovery = recovery_q;
  assign cfg_exp_n = exp_n_q;
  assign cfg_dwell_scale = dwell_scale_q;
  assign cfg_settle = settle_q;
  assign cfg_lane_mask = lane_mask_q;
  assign cfg_win_budget = win_budget_q;
  assign cfg_hs_budget = hs_budget_q;

endmodule
