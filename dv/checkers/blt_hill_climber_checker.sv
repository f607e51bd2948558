module blt_hill_climber_checker #(
    parameter CM2_SEARCH = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    /* verilator lint_off SYMRSVDWORD */
    input logic        abort,
    /* verilator lint_on SYMRSVDWORD */
    input logic        clear,
    input logic        lock_loss,
    input logic        cmd_valid,
    input logic [ 1:0] cmd_type,
    input logic [ 1:0] cmd_tap,
    input logic [ 1:0] cmd_preset,
    input logic        cmd_ready,
    input logic        in_command,  // state machine in ST_COMMAND
    input logic        res_valid,
    input logic [ 2:0] res_code,
    input logic        win_start,
    input logic        win_done,
    input logic        done,
    input logic        busy,
    input logic [ 1:0] reason,
    input logic [ 3:0] lock_mask,
    input logic [ 7:0] final_min,
    input logic [ 7:0] recorded_min,
    input logic [23:0] recorded_fig,
    input logic        metric_taken,  // best preset replaced or move accepted
    input logic        move_accept,
    input logic [ 1:0] best_preset,
    input logic [23:0] offsets,
    input logic        step_job,  // command is a step of a move, not a revert
    input logic [ 3:0] mark_valid,
    input logic [25:0] mark_setting[4]  // preset, c(+1), c(-1) and c(-2) offsets
);

  // The properties are disabled by the asynchronous reset, which Verilator reads as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // TRACKED STATE
  logic        command_pending;
  logic        window_pending;
  logic        previous_valid;
  logic        previous_start;
  logic        previous_taken;
  logic        previous_accept;
  logic [ 7:0] previous_min;
  logic [ 7:0] previous_final;
  logic [23:0] previous_fig;
  logic        previous_waiting;  // command offered and neither taken nor withdrawn by a start
  logic [ 5:0] previous_fields;
  wire  [ 5:0] command_fields = {cmd_type, cmd_tap, cmd_preset};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending <= 1'b0;
      window_pending  <= 1'b0;
      previous_valid  <= 1'b0;
      previous_start  <= 1'b0;
      previous_taken  <= 1'b0;
      previous_accept <= 1'b0;
      previous_min    <= 8'd0;
      previous_final  <= 8'd0;
      previous_fig    <= 24'd0;
      previous_waiting <= 1'b0;
      previous_fields <= 6'd0;
    end else begin
      if (start || abort || res_valid) begin
        command_pending <= 1'b0;
      end else if (cmd_valid && cmd_ready) begin
        command_pending <= 1'b1;
      end
      if (abort) begin
        window_pending <= 1'b0;
      end else if (win_start) begin
        window_pending <= 1'b1;
      end else if (win_done) begin
        window_pending <= 1'b0;
      end
      previous_valid  <= 1'b1;
      previous_start  <= start;
      previous_taken  <= metric_taken;
      previous_accept <= move_accept;
      previous_min    <= recorded_min;
      previous_final  <= final_min;
      previous_fig    <= recorded_fig;
      previous_waiting <= cmd_valid && !cmd_ready && !start && !abort;
      previous_fields <= command_fields;
    end
  end

  // PRESET HANDSHAKE IN PROGRESS
  // From the take of a preset command until the next command is offered, through its
  // result and window. A lock loss may mark only this preset.
  logic       preset_open;
  logic [1:0] open_preset;
  logic [3:0] chargeable;  // presets that the lock loss of the previous cycle may mark
  logic [3:0] chargeable_now;
  logic [3:0] previous_mask;
  wire        preset_take = cmd_valid && cmd_ready && (cmd_type == CMD_PRESET);

  always_comb begin
    chargeable_now = 4'd0;
    if (preset_take) chargeable_now[cmd_preset] = 1'b1;
    else if (preset_open) chargeable_now[open_preset] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_open   <= 1'b0;
      open_preset   <= 2'd0;
      chargeable    <= 4'd0;
      previous_mask <= 4'd0;
    end else begin
      if (start || abort) begin
        preset_open <= 1'b0;
      end else if (preset_take) begin
        preset_open <= 1'b1;
        open_preset <= cmd_preset;
      end else if (cmd_valid) begin
        preset_open <= 1'b0;
      end
      chargeable    <= lock_loss ? chargeable_now : 4'd0;
      previous_mask <= lock_mask;
    end
  end

  wire metric_changed = (recorded_min != previous_min) || (recorded_fig != previous_fig);
  wire metric_improved = (recorded_min > previous_min) ||
      ((recorded_min == 8'd0) && (previous_min == 8'd0) && (recorded_fig < previous_fig));
  wire tap_command = cmd_valid && (cmd_type != CMD_PRESET);

  // STEP SETTINGS
  // The steps of one move run back to back with updated answers. A window, a revert, a
  // preset, a limit answer or a restart ends the run, and the next step starts a new move.
  logic       chain_open;
  logic [1:0] chain_tap;
  logic [1:0] chain_type;
  logic [7:0] chain_reach;

  wire step_offer = tap_command && step_job && !previous_waiting;
  wire chain_continues = chain_open && (chain_tap == cmd_tap) && (chain_type == cmd_type);
  wire [7:0] step_reach = chain_continues ? chain_reach + 8'd1 : 8'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_open  <= 1'b0;
      chain_tap   <= 2'd0;
      chain_type  <= 2'd0;
      chain_reach <= 8'd0;
    end else if (start || abort || win_start) begin
      chain_open <= 1'b0;
    end else if (step_offer) begin
      chain_open  <= 1'b1;
      chain_tap   <= cmd_tap;
      chain_type  <= cmd_type;
      chain_reach <= step_reach;
    end else if (cmd_valid && !step_job) begin
      chain_open <= 1'b0;
    end else if (res_valid && (res_code != RES_UPDATED)) begin
      chain_open <= 1'b0;
    end
  end

  function automatic logic [25:0] requested_setting(input logic [1:0] tap, input logic increment,
                                                    input logic [7:0] reach);
    logic [7:0] offset[4];
    offset[TAP_CM2] = offsets[7:0];
    offset[TAP_CM1] = offsets[15:8];
    offset[TAP_CP1] = offsets[23:16];
    offset[TAP_C0]  = 8'd0;
    offset[tap] = increment ? (offset[tap] + reach) : (offset[tap] - reach);
    return {best_preset, offset[TAP_CP1], offset[TAP_CM1], offset[TAP_CM2]};
  endfunction

  wire [25:0] step_setting = requested_setting(cmd_tap, cmd_type == CMD_INC, step_reach);
  logic step_marked;

  always_comb begin
    step_marked = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (mark_valid[i] && (mark_setting[i] == step_setting)) step_marked = 1'b1;
    end
  end

  // RECORDED METRIC
  assert property (@(posedge clk) disable iff (!rst_n)
      (previous_valid && !previous_start) |-> (final_min >= previous_final))
  else $error("climber: recorded minimum height fell from %0d to %0d", previous_final, final_min);

  assert property (@(posedge clk) disable iff (!rst_n)
      (previous_valid && !previous_start && metric_changed) |-> previous_taken)
  else $error("climber: recorded metric changed without an accepted move or preset");

  assert property (@(posedge clk) disable iff (!rst_n)
      (previous_valid && !previous_start && previous_accept) |-> metric_improved)
  else $error("climber: accepted move did not improve the recorded metric");

  // COMMANDS
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !command_pending)
  else $error("climber: command offered while a result is pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      previous_waiting |-> (cmd_valid && (command_fields == previous_fields)))
  else $error("climber: command withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) step_offer |-> !step_marked)
  else $error("climber: step requests the marked setting %h", step_setting);

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> ((cmd_type == CMD_INC) || (cmd_type == CMD_DEC) || (cmd_type == CMD_PRESET)))
  else $error("climber: illegal command type %0d", cmd_type);

  assert property (@(posedge clk) disable iff (!rst_n) tap_command |-> (cmd_tap != TAP_C0[1:0]))
  else $error("climber: c(0) step requested");

  generate
    if (CM2_SEARCH == 0) begin : g_no_cm2
      assert property (@(posedge clk) disable iff (!rst_n)
          tap_command |-> (cmd_tap != TAP_CM2[1:0]))
      else $error("climber: c(-2) step requested in a build without its search");
    end
  endgenerate

  // LOCK-BREAKING MASK
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_valid |-> ((lock_mask & ~previous_mask & ~chargeable) == 4'd0))
  else $error("climber: lock mask %b marks a preset with no handshake in progress", lock_mask);

  assert property (@(posedge clk) disable iff (!rst_n)
      (lock_loss && cmd_valid && !cmd_ready && (cmd_type == CMD_PRESET)) |=>
      ((lock_mask & ~previous_mask) == 4'd0))
  else $error("climber: lock mask %b marked while a preset command was only offered", lock_mask);

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid == in_command)
  else $error("climber: command offered outside ST_COMMAND, or not offered in it");

  // STOP AND FAILED ENTRY
  // A clear comes with an abort, so nothing can be marked between it and the next start.
  logic stopped;  // clear seen and no start since

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (clear) begin
      stopped <= 1'b1;
    end else if (start) begin
      stopped <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) clear |-> abort)
  else $error("climber: clear without abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> ((lock_mask == 4'd0) && (mark_valid == 4'd0)))
  else $error("climber: lock mask %b, marked settings %b after a clear", lock_mask, mark_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      (start && stopped) |-> ((lock_mask == 4'd0) && (mark_valid == 4'd0)))
  else $error("climber: lock mask %b, marked settings %b at the first start after a clear",
              lock_mask, mark_valid);

  // WINDOWS
  assert property (@(posedge clk) disable iff (!rst_n) win_start |-> !window_pending)
  else $error("climber: window started while one is in flight");

  // RUN
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (!cmd_valid && !win_start))
  else $error("climber: command or window while not busy");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> (!busy && (reason != HCL_RUNNING)))
  else $error("climber: done without a reason or while busy");

  assert property (@(posedge clk) disable iff (!rst_n) busy |-> (reason == HCL_RUNNING))
  else $error("climber: reason %0d reported while running", reason);

  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("climber: done longer than one cycle");

endmodule

bind blt_hill_climber blt_hill_climber_checker #(
    .CM2_SEARCH(CM2_SEARCH)
) u_blt_hill_climber_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .abort       (abort),
    .clear       (clear),
    .lock_loss   (lock_loss),
    .cmd_valid   (cmd_valid),
    .cmd_type    (cmd_type),
    .cmd_tap     (cmd_tap),
    .cmd_preset  (cmd_preset),
    .cmd_ready   (cmd_ready),
    .in_command  (state_q == ST_COMMAND),
    .res_valid   (res_valid),
    .res_code    (res_code),
    .win_start   (win_start),
    .win_done    (win_done),
    .done        (done),
    .busy        (busy),
    .reason      (reason),
    .lock_mask   (lock_mask),
    .final_min   (final_min),
    .recorded_min(recorded_min_q),
    .recorded_fig(recorded_fig_q),
    .metric_taken(preset_take | move_accept),
    .move_accept (move_accept),
    .best_preset (best_preset),
    .offsets     (offsets),
    .step_job    (job_q == JOB_STEP),
    .mark_valid  ({g_mark[3].valid_q, g_mark[2].valid_q, g_mark[1].valid_q, g_mark[0].valid_q}),
    .mark_setting('{g_mark[0].setting_q, g_mark[1].setting_q, g_mark[2].setting_q, g_mark[3].setting_q})
);

// The climber counts a step or revert as taken in the cycle it is offered. In the block that
// holds, because the request engine reports each result in the cycle it enters ready, and a
// move command always follows a result.
module blt_climb_take_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       climb_abort,
    input logic       cmd_valid,
    input logic [1:0] cmd_type,
    input logic       cmd_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && (cmd_type != CMD_PRESET) && !climb_abort) |-> cmd_ready)
  else $error("climber: step or revert offered to a request engine that is not ready");

endmodule
