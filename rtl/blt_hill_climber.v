// Partner transmit equalizer search by preset scan and coordinate descent.
module blt_hill_climber #(
    parameter CM2_SEARCH = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    // The port name is shared with the top level; its clash with a C++ word is harmless.
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        clear,
    input  wire [ 7:0] cfg_win_budget,
    input  wire [ 9:0] cfg_hs_budget,
    input  wire        lock_loss,
    output wire        cmd_valid,
    output wire [ 1:0] cmd_type,
    output wire [ 1:0] cmd_tap,
    output wire [ 1:0] cmd_preset,
    input  wire        cmd_ready,
    input  wire        res_valid,
    input  wire [ 2:0] res_code,
    output wire        win_start,
    input  wire        win_done,
    input  wire [ 7:0] min_height,
    input  wire [23:0] closed_fig,
    output wire        done,
    output wire        busy,
    output wire [ 1:0] best_preset,
    output wire [ 1:0] reason,
    output wire [ 7:0] final_min,
    output wire [ 3:0] lock_mask,
    output wire [23:0] offsets,
    output wire [ 7:0] windows,
    output wire [15:0] handshakes
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUILD OPTION CHECK
  generate
    if ((CM2_SEARCH != 0) && (CM2_SEARCH != 1)) begin : g_illegal_cm2_search
      // Elaboration stops on this missing module, which names the parameter.
      blt_illegal_parameter_CM2_SEARCH u_illegal ();
    end
  endgenerate

  // WIDTHS AND ENCODINGS
  localparam integer STATE_W = 4;
  localparam integer JOB_W = 2;
  localparam integer STEP_W = 2;
  localparam integer OFFSET_W = 8;
  localparam integer HEIGHT_W = 8;
  localparam integer FIG_W = 24;
  localparam integer WINDOWS_W = 8;
  localparam integer HANDSHAKES_W = 16;

  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_PRESET_SCAN = 4'd1;  // next preset not in the mask
  localparam [STATE_W-1:0] ST_PRESET_END = 4'd2;  // return the partner to the best preset
  localparam [STATE_W-1:0] ST_COMMAND = 4'd3;  // command offered to the request engine
  localparam [STATE_W-1:0] ST_RESULT = 4'd4;  // command accepted, result awaited
  localparam [STATE_W-1:0] ST_WINDOW = 4'd5;  // window start once no window is in flight
  localparam [STATE_W-1:0] ST_WINDOW_WAIT = 4'd6;
  localparam [STATE_W-1:0] ST_SAMPLE = 4'd7;  // metric taken the cycle after window done
  localparam [STATE_W-1:0] ST_JUDGE = 4'd8;
  localparam [STATE_W-1:0] ST_TAP_START = 4'd9;
  localparam [STATE_W-1:0] ST_BUDGET = 4'd10;  // budget check before every move
  localparam [STATE_W-1:0] ST_TRY_OTHER = 4'd11;
  localparam [STATE_W-1:0] ST_NEXT_TAP = 4'd12;
  localparam [STATE_W-1:0] ST_SCREEN = 4'd13;  // move compared with the marked settings

  localparam [JOB_W-1:0] JOB_MEASURE = 2'd0;  // preset handshake and window
  localparam [JOB_W-1:0] JOB_RETURN = 2'd1;  // preset handshake back to the best
  localparam [JOB_W-1:0] JOB_STEP = 2'd2;  // one step of a move
  localparam [JOB_W-1:0] JOB_REVERT = 2'd3;  // one step back after a rejected move

  localparam [STEP_W-1:0] FIRST_STEP = HCL_START_STEP[STEP_W-1:0];
  localparam [STEP_W-1:0] LAST_STEP = 2'd1;
  localparam CM2_BUILT = (CM2_SEARCH == 1);
  localparam integer MARKS = 4;
  localparam integer MARK_INDEX_W = 2;
  localparam integer SETTING_W = 2 + 3 * OFFSET_W;  // best preset and the three offsets

  generate
    if ((HCL_START_STEP < 1) || (HCL_START_STEP >= (1 << STEP_W))) begin : g_illegal_start_step
      blt_illegal_parameter_HCL_START_STEP u_illegal ();
    end
  endgenerate

  // STATE
  reg [STATE_W-1:0] state_q;
  reg [JOB_W-1:0] job_q;
  reg busy_q;
  reg done_q;
  reg [1:0] reason_q;
  reg cmd_valid_q;
  reg [1:0] cmd_type_q;
  reg [TAP_IDX_W-1:0] tap_q;
  reg [1:0] cmd_preset_q;
  reg win_start_q;
  reg window_pending_q;  // own window in flight, kept over a start but not an abort
  reg [3:0] lock_mask_q;

  // PRESET SCAN
  reg [2:0] scan_q;  // preset index, 4 once all are done
  reg measured_any_q;
  reg [1:0] last_measured_q;
  reg [1:0] best_preset_q;

  // DESCENT
  reg [STEP_W-1:0] step_q;
  reg [STEP_W-1:0] taken_q;
  reg [STEP_W-1:0] remaining_q;
  reg increment_q;  // direction of the present move
  reg other_tried_q;
  reg pass_accepted_q;
  reg last_increment_cm2_q;
  reg last_increment_cm1_q;
  reg last_increment_cp1_q;
  reg [OFFSET_W-1:0] offset_cm2_q;
  reg [OFFSET_W-1:0] offset_cm1_q;
  reg [OFFSET_W-1:0] offset_cp1_q;
  reg [OFFSET_W-1:0] far_offset_q;  // tap offset of the farthest setting the move requested
  reg far_marked_q;

  // METRIC
  reg [HEIGHT_W-1:0] recorded_min_q;
  reg [FIG_W-1:0] recorded_fig_q;
  reg [HEIGHT_W-1:0] sample_min_q;
  reg [FIG_W-1:0] sample_fig_q;

  // COUNTS
  reg [WINDOWS_W-1:0] windows_q;
  reg [HANDSHAKES_W-1:0] handshakes_q;

  // EVENTS
  // Abort wins over start, and both win over anything the state machine would do.
  wire run_start = start & ~abort;
  wire running = ~start & ~abort;

  wire result_seen = running & (state_q == ST_RESULT) & res_valid;
  wire result_failed = result_seen & (res_code == RES_FAILED);
  wire result_ok = result_seen & ~result_failed;
  wire result_updated = result_ok & (res_code == RES_UPDATED);
  wire window_issue = running & (state_q == ST_WINDOW) & ~window_pending_q;
  wire judging = running & (state_q == ST_JUDGE);

  wire sample_higher = sample_min_q > recorded_min_q;
  wire both_closed = (sample_min_q == {HEIGHT_W{1'b0}}) & (recorded_min_q == {HEIGHT_W{1'b0}});
  wire sample_less_closed = sample_fig_q < recorded_fig_q;
  wire metric_better = sample_higher | (both_closed & sample_less_closed);

  wire preset_take = judging & (job_q == JOB_MEASURE) & (~measured_any_q | metric_better);
  wire move_accept = judging & (job_q == JOB_STEP) & metric_better;

  wire window_budget_spent = windows_q >= cfg_win_budget;
  wire handshake_budget_spent = handshakes_q >= {{(HANDSHAKES_W - 10) {1'b0}}, cfg_hs_budget};

  wire taken_next_full = (taken_q + 1'b1) == step_q;
  wire remaining_last = remaining_q == LAST_STEP;

  // LOCK-BREAKING MASK
  // A lock loss is charged to the preset of the handshake or window in progress. The
  // handshake starts in the cycle the request engine takes the command, because a command
  // offered in init or blind has not gone out.
  wire command_take = cmd_valid_q & cmd_ready;
  wire preset_job = (job_q == JOB_MEASURE) | (job_q == JOB_RETURN);
  wire preset_handshake = preset_job & (command_take | (state_q == ST_RESULT));
  wire preset_window_state = (state_q == ST_WINDOW) | (state_q == ST_WINDOW_WAIT);
  wire preset_window = (job_q == JOB_MEASURE) & preset_window_state;
  wire lock_mark = lock_loss & busy_q & (preset_handshake | preset_window);
  wire [3:0] lock_mask_marked = lock_mask_q | ({3'd0, lock_mark} << cmd_preset_q);
  wire mask_full_start = start & (lock_mask_marked == 4'hF);

  // A restart aborts without a clear, so the mask survives it. A clear also wins over a start
  // in its cycle, because that training began before the STOP or failed entry behind the clear.
  // A full mask would leave nothing to measure, so a start clears it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_mask_q <= 4'd0;
    end else if (clear || mask_full_start) begin
      lock_mask_q <= 4'd0;
    end else begin
      lock_mask_q <= lock_mask_marked;
    end
  end

  // WINDOW IN FLIGHT
  // The done of a window cut off by an abort is dropped on its way here, so an abort forgets
  // the window. A start alone waits for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pending_q <= 1'b0;
    end else if (abort) begin
      window_pending_q <= 1'b0;
    end else if (window_issue) begin
      window_pending_q <= 1'b1;
    end else if (win_done) begin
      window_pending_q <= 1'b0;
    end
  end

  // COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_q    <= {WINDOWS_W{1'b0}};
      handshakes_q <= {HANDSHAKES_W{1'b0}};
    end else if (run_start) begin
      windows_q    <= {WINDOWS_W{1'b0}};
      handshakes_q <= {HANDSHAKES_W{1'b0}};
    end else begin
      if (window_issue && (windows_q != {WINDOWS_W{1'b1}})) begin
        windows_q <= windows_q + 1'b1;
      end
      if (result_ok && (handshakes_q != {HANDSHAKES_W{1'b1}})) begin
        handshakes_q <= handshakes_q + 1'b1;
      end
    end
  end

  // METRIC SAMPLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_min_q <= {HEIGHT_W{1'b0}};
      sample_fig_q <= {FIG_W{1'b0}};
    end else if (state_q == ST_SAMPLE) begin
      sample_min_q <= min_height;
      sample_fig_q <= closed_fig;
    end
  end

  // RECORDED METRIC AND BEST PRESET
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded_min_q  <= {HEIGHT_W{1'b0}};
      recorded_fig_q  <= {FIG_W{1'b0}};
      best_preset_q   <= 2'd0;
      measured_any_q  <= 1'b0;
      last_measured_q <= 2'd0;
    end else if (run_start) begin
      recorded_min_q  <= {HEIGHT_W{1'b0}};
      recorded_fig_q  <= {FIG_W{1'b0}};
      best_preset_q   <= 2'd0;
      measured_any_q  <= 1'b0;
      last_measured_q <= 2'd0;
    end else begin
      if (preset_take || move_accept) begin
        recorded_min_q <= sample_min_q;
        recorded_fig_q <= sample_fig_q;
      end
      if (preset_take) begin
        best_preset_q <= cmd_preset_q;
      end
      if (judging && (job_q == JOB_MEASURE)) begin
        measured_any_q  <= 1'b1;
        last_measured_q <= cmd_preset_q;
      end
    end
  end

  // OFFSETS AND LAST DIRECTIONS
  wire [OFFSET_W-1:0] taken_wide = {{(OFFSET_W - STEP_W) {1'b0}}, taken_q};
  wire [OFFSET_W-1:0] offset_delta = increment_q ? taken_wide : (~taken_wide + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_cm2_q         <= {OFFSET_W{1'b0}};
      offset_cm1_q         <= {OFFSET_W{1'b0}};
      offset_cp1_q         <= {OFFSET_W{1'b0}};
      last_increment_cm2_q <= 1'b1;
      last_increment_cm1_q <= 1'b0;
      last_increment_cp1_q <= 1'b0;
    end else if (run_start) begin
      offset_cm2_q         <= {OFFSET_W{1'b0}};
      offset_cm1_q         <= {OFFSET_W{1'b0}};
      offset_cp1_q         <= {OFFSET_W{1'b0}};
      last_increment_cm2_q <= 1'b1;
      last_increment_cm1_q <= 1'b0;
      last_increment_cp1_q <= 1'b0;
    end else if (move_accept) begin
      case (tap_q)
        TAP_CM2[TAP_IDX_W-1:0]: begin
          offset_cm2_q         <= offset_cm2_q + offset_delta;
          last_increment_cm2_q <= increment_q;
        end
        TAP_CM1[TAP_IDX_W-1:0]: begin
          offset_cm1_q         <= offset_cm1_q + offset_delta;
          last_increment_cm1_q <= increment_q;
        end
        TAP_CP1[TAP_IDX_W-1:0]: begin
          offset_cp1_q         <= offset_cp1_q + offset_delta;
          last_increment_cp1_q <= increment_q;
        end
        default: begin
        end
      endcase
    end
  end

  reg last_increment;

  always @(*) begin
    case (tap_q)
      TAP_CM2[TAP_IDX_W-1:0]: last_increment = last_increment_cm2_q;
      TAP_CM1[TAP_IDX_W-1:0]: last_increment = last_increment_cm1_q;
      default:                last_increment = last_increment_cp1_q;
    endcase
  end

  // TAP ORDER
  reg [TAP_IDX_W-1:0] tap_following;
  reg                 pass_over;

  always @(*) begin
    tap_following = TAP_CM1[TAP_IDX_W-1:0];
    pass_over     = 1'b1;
    if (tap_q == TAP_CM1[TAP_IDX_W-1:0]) begin
      tap_following = TAP_CP1[TAP_IDX_W-1:0];
      pass_over     = 1'b0;
    end else if ((tap_q == TAP_CP1[TAP_IDX_W-1:0]) && CM2_BUILT) begin
      tap_following = TAP_CM2[TAP_IDX_W-1:0];
      pass_over     = 1'b0;
    end
  end

  // MARKED SETTINGS
  reg [OFFSET_W-1:0] tap_offset;

  always @(*) begin
    case (tap_q)
      TAP_CM2[TAP_IDX_W-1:0]: tap_offset = offset_cm2_q;
      TAP_CM1[TAP_IDX_W-1:0]: tap_offset = offset_cm1_q;
      default:                tap_offset = offset_cp1_q;
    endcase
  end

  wire [OFFSET_W-1:0] direction = increment_q ? {{(OFFSET_W - 1) {1'b0}}, 1'b1} : {OFFSET_W{1'b1}};
  wire move_job = (job_q == JOB_STEP) | (job_q == JOB_REVERT);

  // A step or revert is offered only after the result of an earlier handshake, and the
  // request engine stays ready from that result, so a move's ST_COMMAND is its take cycle.
  wire handshake_state = (state_q == ST_COMMAND) | (state_q == ST_RESULT);
  wire window_state = (state_q == ST_WINDOW) | (state_q == ST_WINDOW_WAIT) |
      (state_q == ST_SAMPLE) | (state_q == ST_JUDGE);
  wire move_in_flight = busy_q & move_job & (handshake_state | window_state);

  wire [MARKS-1:0] mark_hit;
  wire move_blocked = |mark_hit;

  // Start and abort are left out of these terms to keep the start port off the adder. A
  // stale farthest setting is never used, because every move sets it before it is in flight.
  wire move_issue = (state_q == ST_SCREEN) & ~move_blocked;
  wire step_job_result = (state_q == ST_RESULT) & res_valid & (job_q == JOB_STEP);
  wire step_follows = step_job_result & (res_code == RES_UPDATED) & ~taken_next_full;
  wire step_refused = step_job_result & (res_code != RES_UPDATED);

  // A step refused at a limit leaves the partner where it was, so the farthest setting
  // falls back by one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_offset_q <= {OFFSET_W{1'b0}};
    end else if (move_issue) begin
      far_offset_q <= tap_offset + direction;
    end else if (step_follows) begin
      far_offset_q <= far_offset_q + direction;
    end else if (step_refused) begin
      far_offset_q <= far_offset_q - direction;
    end
  end

  wire mark_write = lock_loss & move_in_flight & ~far_marked_q;
  wire marks_clear = clear | mask_full_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_marked_q <= 1'b0;
    end else if (move_issue || step_follows || step_refused) begin
      far_marked_q <= 1'b0;
    end else if (mark_write) begin
      far_marked_q <= 1'b1;
    end
  end

  wire [OFFSET_W-1:0] far_cm2 = (tap_q == TAP_CM2[TAP_IDX_W-1:0]) ? far_offset_q : offset_cm2_q;
  wire [OFFSET_W-1:0] far_cm1 = (tap_q == TAP_CM1[TAP_IDX_W-1:0]) ? far_offset_q : offset_cm1_q;
  wire [OFFSET_W-1:0] far_cp1 = (tap_q == TAP_CP1[TAP_IDX_W-1:0]) ? far_offset_q : offset_cp1_q;
  wire [SETTING_W-1:0] far_setting = {best_preset_q, far_cp1, far_cm1, far_cm2};

  // Entries are written in turn, so the next one to write is the oldest.
  reg [MARK_INDEX_W-1:0] mark_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_next_q <= {MARK_INDEX_W{1'b0}};
    end else if (marks_clear) begin
      mark_next_q <= {MARK_INDEX_W{1'b0}};
    end else if (mark_write) begin
      mark_next_q <= mark_next_q + 1'b1;
    end
  end

  // The comparison is loaded into the _s1 registers in ST_BUDGET and judged in ST_SCREEN.
  wire [OFFSET_W-1:0] step_wide = {{(OFFSET_W - STEP_W) {1'b0}}, step_q};

  genvar mark;
  generate
    for (mark = 0; mark < MARKS; mark = mark + 1) begin : g_mark
      reg valid_q;
      reg [SETTING_W-1:0] setting_q;
      reg match_s1;
      reg [OFFSET_W-1:0] distance_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q   <= 1'b0;
          setting_q <= {SETTING_W{1'b0}};
        end else if (marks_clear) begin
          valid_q <= 1'b0;
        end else if (mark_write && (mark_next_q == mark)) begin
          valid_q   <= 1'b1;
          setting_q <= far_setting;
        end
      end

      wire [1:0] entry_preset = setting_q[3*OFFSET_W+:2];
      wire [OFFSET_W-1:0] entry_cm2 = setting_q[0+:OFFSET_W];
      wire [OFFSET_W-1:0] entry_cm1 = setting_q[OFFSET_W+:OFFSET_W];
      wire [OFFSET_W-1:0] entry_cp1 = setting_q[2*OFFSET_W+:OFFSET_W];

      wire same_cm2 = (tap_q == TAP_CM2[TAP_IDX_W-1:0]) | (entry_cm2 == offset_cm2_q);
      wire same_cm1 = (tap_q == TAP_CM1[TAP_IDX_W-1:0]) | (entry_cm1 == offset_cm1_q);
      wire same_cp1 = (tap_q == TAP_CP1[TAP_IDX_W-1:0]) | (entry_cp1 == offset_cp1_q);
      wire same_others = same_cm2 & same_cm1 & same_cp1 & (entry_preset == best_preset_q);

      reg [OFFSET_W-1:0] entry_tap;

      always @(*) begin
        case (tap_q)
          TAP_CM2[TAP_IDX_W-1:0]: entry_tap = entry_cm2;
          TAP_CM1[TAP_IDX_W-1:0]: entry_tap = entry_cm1;
          default:                entry_tap = entry_cp1;
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          match_s1    <= 1'b0;
          distance_s1 <= {OFFSET_W{1'b0}};
        end else if (state_q == ST_BUDGET) begin
          match_s1    <= valid_q & same_others;
          distance_s1 <= increment_q ? (entry_tap - tap_offset) : (tap_offset - entry_tap);
        end
      end

      // Hit when the entry lies 1 to s steps out in the move's direction
      assign mark_hit[mark] = match_s1 & (distance_s1 != {OFFSET_W{1'b0}}) &
          (distance_s1 <= step_wide);
    end
  endgenerate

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      job_q           <= JOB_MEASURE;
      busy_q          <= 1'b0;
      done_q          <= 1'b0;
      reason_q        <= HCL_RUNNING;
      cmd_valid_q     <= 1'b0;
      cmd_type_q      <= CMD_PRESET;
      tap_q           <= TAP_CM1[TAP_IDX_W-1:0];
      cmd_preset_q    <= 2'd0;
      win_start_q     <= 1'b0;
      scan_q          <= 3'd0;
      step_q          <= FIRST_STEP;
      taken_q         <= {STEP_W{1'b0}};
      remaining_q     <= {STEP_W{1'b0}};
      increment_q     <= 1'b0;
      other_tried_q   <= 1'b0;
      pass_accepted_q <= 1'b0;
    end else begin
      done_q      <= 1'b0;
      win_start_q <= 1'b0;

      if (abort) begin
        state_q     <= ST_IDLE;
        busy_q      <= 1'b0;
        cmd_valid_q <= 1'b0;
      end else if (start) begin
        state_q         <= ST_PRESET_SCAN;
        job_q           <= JOB_MEASURE;
        busy_q          <= 1'b1;
        reason_q        <= HCL_RUNNING;
        cmd_valid_q     <= 1'b0;
        tap_q           <= TAP_CM1[TAP_IDX_W-1:0];
        scan_q          <= 3'd0;
        step_q          <= FIRST_STEP;
        pass_accepted_q <= 1'b0;
      end else begin
        case (state_q)

          // PRESETS
          ST_PRESET_SCAN: begin
            if (scan_q[2]) begin
              state_q <= ST_PRESET_END;
            end else if (lock_mask_q[scan_q[1:0]]) begin
              scan_q <= scan_q + 1'b1;
            end else begin
              job_q        <= JOB_MEASURE;
              cmd_type_q   <= CMD_PRESET;
              cmd_preset_q <= scan_q[1:0];
              cmd_valid_q  <= 1'b1;
              state_q      <= ST_COMMAND;
            end
          end

          ST_PRESET_END: begin
            if (measured_any_q && (best_preset_q != last_measured_q)) begin
              job_q        <= JOB_RETURN;
              cmd_type_q   <= CMD_PRESET;
              cmd_preset_q <= best_preset_q;
              cmd_valid_q  <= 1'b1;
              state_q      <= ST_COMMAND;
            end else begin
              state_q <= ST_TAP_START;
            end
          end

          // HANDSHAKE
          ST_COMMAND: begin
            if (cmd_ready) begin
              cmd_valid_q <= 1'b0;
              state_q     <= ST_RESULT;
            end
          end

          ST_RESULT: begin
            if (result_failed) begin
              busy_q  <= 1'b0;
              state_q <= ST_IDLE;
            end else if (result_ok) begin
              case (job_q)
                JOB_MEASURE: state_q <= ST_WINDOW;
                JOB_RETURN:  state_q <= ST_TAP_START;
                JOB_STEP: begin
                  if (result_updated) begin
                    taken_q <= taken_q + 1'b1;
                    if (taken_next_full) begin
                      state_q <= ST_WINDOW;
                    end else begin
                      cmd_valid_q <= 1'b1;
                      state_q     <= ST_COMMAND;
                    end
                  end else if (taken_q != {STEP_W{1'b0}}) begin
                    state_q <= ST_WINDOW;
                  end else begin
                    state_q <= ST_TRY_OTHER;
                  end
                end
                default: begin
                  remaining_q <= remaining_q - 1'b1;
                  if (remaining_last) begin
                    state_q <= ST_TRY_OTHER;
                  end else begin
                    cmd_valid_q <= 1'b1;
                    state_q     <= ST_COMMAND;
                  end
                end
              endcase
            end
          end

          // WINDOW
          ST_WINDOW: begin
            if (!window_pending_q) begin
              win_start_q <= 1'b1;
              state_q     <= ST_WINDOW_WAIT;
            end
          end

          ST_WINDOW_WAIT: begin
            if (win_done) begin
              state_q <= ST_SAMPLE;
            end
          end

          ST_SAMPLE: begin
            state_q <= ST_JUDGE;
          end

          ST_JUDGE: begin
            if (job_q == JOB_MEASURE) begin
              scan_q  <= scan_q + 1'b1;
              state_q <= ST_PRESET_SCAN;
            end else if (metric_better) begin
              pass_accepted_q <= 1'b1;
              state_q         <= ST_NEXT_TAP;
            end else begin
              job_q       <= JOB_REVERT;
              remaining_q <= taken_q;
              cmd_type_q  <= increment_q ? CMD_DEC : CMD_INC;
              cmd_valid_q <= 1'b1;
              state_q     <= ST_COMMAND;
            end
          end

          // DESCENT
          ST_TAP_START: begin
            increment_q   <= last_increment;
            other_tried_q <= 1'b0;
            state_q       <= ST_BUDGET;
          end

          ST_TRY_OTHER: begin
            if (other_tried_q) begin
              state_q <= ST_NEXT_TAP;
            end else begin
              increment_q   <= ~increment_q;
              other_tried_q <= 1'b1;
              state_q       <= ST_BUDGET;
            end
          end

          ST_BUDGET: begin
            if (window_budget_spent) begin
              reason_q <= HCL_WIN_BUDGET;
              done_q   <= 1'b1;
              busy_q   <= 1'b0;
              state_q  <= ST_IDLE;
            end else if (handshake_budget_spent) begin
              reason_q <= HCL_HS_BUDGET;
              done_q   <= 1'b1;
              busy_q   <= 1'b0;
              state_q  <= ST_IDLE;
            end else begin
              state_q <= ST_SCREEN;
            end
          end

          ST_SCREEN: begin
            if (move_blocked) begin
              state_q <= ST_TRY_OTHER;
            end else begin
              job_q       <= JOB_STEP;
              taken_q     <= {STEP_W{1'b0}};
              cmd_type_q  <= increment_q ? CMD_INC : CMD_DEC;
              cmd_valid_q <= 1'b1;
              state_q     <= ST_COMMAND;
            end
          end

          ST_NEXT_TAP: begin
            tap_q <= tap_following;
            if (!pass_over) begin
              state_q <= ST_TAP_START;
            end else if (pass_accepted_q) begin
              pass_accepted_q <= 1'b0;
              state_q         <= ST_TAP_START;
            end else if (step_q == LAST_STEP) begin
              reason_q <= HCL_CONVERGED;
              done_q   <= 1'b1;
              busy_q   <= 1'b0;
              state_q  <= ST_IDLE;
            end else begin
              step_q  <= step_q >> 1;
              state_q <= ST_TAP_START;
            end
          end

          default: begin
            state_q <= ST_IDLE;
          end

        endcase
      end
    end
  end

  // OUTPUTS
  assign cmd_valid   = cmd_valid_q;
  assign cmd_type    = cmd_type_q;
  assign cmd_tap     = tap_q;
  assign cmd_preset  = cmd_preset_q;
  assign win_start   = win_start_q;
  assign done        = done_q;
  assign busy        = busy_q;
  assign best_preset = best_preset_q;
  assign reason      = reason_q;
  assign final_min   = recorded_min_q;
  assign lock_mask   = lock_mask_q;
  assign offsets     = {offset_cp1_q, offset_cm1_q, offset_cm2_q};
  assign windows     = windows_q;
  assign handshakes  = handshakes_q;

endmodule
