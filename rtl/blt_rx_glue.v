// Receive-side steering between the supervisor, the request engine and the eye monitor.
module blt_rx_glue #(
    parameter BG_MONITOR = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        slot_tick,
    input  wire [ 2:0] sup_state,
    input  wire        sup_mission,
    input  wire        sup_train_start,
    input  wire        sup_go_idle,
    input  wire        sup_restart_pulse,
    input  wire        sup_failed_entered,
    input  wire        cfg_climb_en,
    input  wire        cfg_bg_en,
    input  wire [15:0] cfg_bg_interval,
    // deframer
    output wire        dfr_clock_enable,
    output wire        dfr_search_restart,
    input  wire        dfr_frame_good_raw,
    input  wire        dfr_frame_end_raw,
    input  wire        dfr_frame_pending_raw,
    input  wire        dfr_locked_raw,
    input  wire        dfr_crc_error_raw,
    input  wire        dfr_lock_loss_raw,
    output wire        dfr_frame_good,
    output wire        dfr_frame_end,
    output wire        dfr_frame_pending,
    output wire        dfr_locked,
    output wire        dfr_crc_error,
    output wire        dfr_lock_loss,
    // request engine commands
    input  wire        hcl_cmd_valid,
    input  wire [ 1:0] hcl_cmd_type,
    input  wire [ 1:0] hcl_cmd_tap,
    input  wire [ 1:0] hcl_cmd_preset,
    input  wire        sw_cmd_valid,
    input  wire [ 1:0] sw_cmd_type,
    input  wire [ 1:0] sw_cmd_tap,
    input  wire [ 1:0] sw_cmd_preset,
    input  wire        req_cmd_ready,
    input  wire        req_res_valid,
    input  wire        req_fail,
    output wire        req_cmd_valid,
    output wire [ 1:0] req_cmd_type,
    output wire [ 1:0] req_cmd_tap,
    output wire [ 1:0] req_cmd_preset,
    output wire        hcl_cmd_ready,
    output wire        sw_cmd_ready,
    output wire        hcl_res_valid,
    output wire        sw_res_valid,
    output wire        sup_req_fail,
    // hill climber
    output wire        hcl_start,
    output wire        hcl_abort,
    output wire        hcl_clear,
    // eye monitor
    input  wire        hcl_win_start,
    input  wire        sw_win_start,
    input  wire        eye_win_busy,
    input  wire        eye_win_done,
    output wire        eye_win_start,
    output wire        eye_win_abort,
    output wire        eye_bg_mode,
    output wire        hcl_win_done,
    output wire        bg_win_done
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire in_train;
  wire in_idle;

  assign in_train = (sup_state == SUP_TRAIN);
  assign in_idle  = (sup_state == SUP_IDLE);

  // DEFRAMER GATING
  // The deframer holds its outputs while its clock is stopped, so a pulse
  // that was high when the gate closed would repeat every cycle. Its outputs
  // count only in the cycle after an edge that reached it.
  reg dfr_active_q;

  assign dfr_clock_enable = ~sup_mission;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfr_active_q <= 1'b1;
    end else begin
      dfr_active_q <= dfr_clock_enable | test_en;
    end
  end

  assign dfr_search_restart = dfr_clock_enable & ~dfr_active_q;
  assign dfr_frame_good     = dfr_frame_good_raw & dfr_active_q;
  assign dfr_frame_end      = dfr_frame_end_raw & dfr_active_q;
  assign dfr_frame_pending  = dfr_frame_pending_raw & dfr_active_q;
  assign dfr_locked         = dfr_locked_raw & dfr_active_q;
  assign dfr_crc_error      = dfr_crc_error_raw & dfr_active_q;
  assign dfr_lock_loss      = dfr_lock_loss_raw & dfr_active_q;

  // COMMAND MUX
  // Results go back to whoever issued the accepted command. In the cycle
  // after a training start or stop the engine may still report the command
  // it has just dropped, so that report reaches neither the climber nor the
  // supervisor.
  reg  cmd_owner_sw_q;
  reg  settle_q;
  reg  hcl_start_q;
  wire cmd_accept;

  assign req_cmd_valid  = in_train ? hcl_cmd_valid : (in_idle & sw_cmd_valid);
  assign req_cmd_type   = in_train ? hcl_cmd_type : sw_cmd_type;
  assign req_cmd_tap    = in_train ? hcl_cmd_tap : sw_cmd_tap;
  assign req_cmd_preset = in_train ? hcl_cmd_preset : sw_cmd_preset;
  assign hcl_cmd_ready  = req_cmd_ready & in_train;
  assign sw_cmd_ready   = req_cmd_ready & in_idle;
  assign cmd_accept     = req_cmd_valid & req_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_owner_sw_q <= 1'b0;
      settle_q       <= 1'b0;
      hcl_start_q    <= 1'b0;
    end else begin
      if (cmd_accept) begin
        cmd_owner_sw_q <= in_idle;
      end else if (sup_train_start) begin
        cmd_owner_sw_q <= 1'b0;
      end
      settle_q    <= sup_train_start | sup_go_idle;
      hcl_start_q <= sup_train_start & cfg_climb_en;
    end
  end

  assign hcl_res_valid = req_res_valid & ~cmd_owner_sw_q & ~settle_q;
  assign sw_res_valid  = req_res_valid & cmd_owner_sw_q;
  assign sup_req_fail  = req_fail & ~cmd_owner_sw_q & ~settle_q;

  // HILL CLIMBER START, ABORT AND CLEAR
  assign hcl_start     = hcl_start_q;
  assign hcl_abort     = sup_restart_pulse | sup_go_idle | sup_failed_entered;
  assign hcl_clear     = sup_go_idle | sup_failed_entered;

  // EYE MONITOR OWNERSHIP
  // A climber window whose climber was aborted runs to its end and its result
  // is dropped. A background window is aborted in the first cycle out of
  // mission, so the monitor is free for the climber in the next. A climber
  // start that meets a busy monitor waits for it, and one in the cycle of its
  // abort is dropped. A software window needs no owner, because its result
  // is read from the registers. Its start comes in the cycle after the
  // accepted access, which can be the first cycle of training, so it is not
  // checked against the state again and a climber start in that cycle waits.
  reg  hcl_owner_q;
  reg  hcl_pending_q;
  reg  recent_start_q;
  reg  bg_busy_q;  // background window in flight
  wire eye_free;
  wire start_hcl;
  wire start_sw;
  wire start_bg;

  assign eye_free = ~eye_win_busy & ~recent_start_q;
  assign start_hcl = (hcl_win_start | hcl_pending_q) & in_train & eye_free & ~sw_win_start &
      ~hcl_abort;
  assign start_sw = sw_win_start & eye_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcl_owner_q    <= 1'b0;
      hcl_pending_q  <= 1'b0;
      recent_start_q <= 1'b0;
      bg_busy_q      <= 1'b0;
    end else begin
      recent_start_q <= eye_win_start;

      if (start_hcl) begin
        hcl_owner_q <= 1'b1;
      end else if (start_sw || start_bg || eye_win_done || hcl_abort) begin
        hcl_owner_q <= 1'b0;
      end

      if (start_hcl || hcl_abort || !in_train) begin
        hcl_pending_q <= 1'b0;
      end else if (hcl_win_start) begin
        hcl_pending_q <= 1'b1;
      end

      if (start_bg) begin
        bg_busy_q <= 1'b1;
      end else if (eye_win_done || eye_win_abort) begin
        bg_busy_q <= 1'b0;
      end
    end
  end

  assign eye_win_start = start_hcl | start_sw | start_bg;
  assign eye_bg_mode   = start_bg | bg_busy_q;
  assign hcl_win_done  = eye_win_done & hcl_owner_q;
  assign bg_win_done   = eye_win_done & bg_busy_q;

  // BACKGROUND SCHEDULE
  generate
    if (BG_MONITOR != 0) begin : g_bg_schedule
      reg  [15:0] bg_count_q;
      reg         bg_due_q;  // interval reached, one cycle late
      wire        bg_run;
      wire        bg_due;

      assign bg_run = sup_mission & cfg_bg_en;
      assign bg_due = (bg_count_q >= cfg_bg_interval);
      assign start_bg = bg_run & bg_due_q & ~bg_busy_q & eye_free;

      // Only while busy, so no other start can fall in the abort cycle.
      assign eye_win_abort = bg_busy_q & ~sup_mission & eye_win_busy;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bg_count_q <= 16'd0;
          bg_due_q   <= 1'b0;
        end else begin
          bg_due_q <= bg_run & bg_due & ~start_bg;
          if (!bg_run || start_bg) begin
            bg_count_q <= 16'd0;
          end else if (slot_tick && !bg_due && !bg_busy_q) begin
            bg_count_q <= bg_count_q + 16'd1;
          end
        end
      end
    end else begin : g_no_bg_schedule
      // The schedule inputs have no reader in this build.
      /* verilator lint_off UNUSEDSIGNAL */
      wire bg_inputs_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign bg_inputs_unused = slot_tick | cfg_bg_en | (|cfg_bg_interval);
      assign start_bg = 1'b0;
      assign eye_win_abort = 1'b0;
    end
  endgenerate

endmodule
