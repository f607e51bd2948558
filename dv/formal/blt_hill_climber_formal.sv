module blt_hill_climber_formal #(
    parameter CM2_SEARCH = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire        abort,
    input wire        clear,
    input wire [ 7:0] cfg_win_budget,
    input wire [ 9:0] cfg_hs_budget,
    input wire        lock_loss,
    input wire        cmd_ready,
    input wire        res_valid,
    input wire [ 2:0] res_code,
    input wire        win_done,
    input wire [ 7:0] min_height,
    input wire [23:0] closed_fig
);

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // CLIMBER
  // Window results, handshake results and lock losses are free inputs.
  blt_hill_climber #(
      .CM2_SEARCH(CM2_SEARCH)
  ) u_climber (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .abort         (abort),
      .clear         (clear),
      .cfg_win_budget(cfg_win_budget),
      .cfg_hs_budget (cfg_hs_budget),
      .lock_loss     (lock_loss),
      .cmd_valid     (),
      .cmd_type      (),
      .cmd_tap       (),
      .cmd_preset    (),
      .cmd_ready     (cmd_ready),
      .res_valid     (res_valid),
      .res_code      (res_code),
      .win_start     (),
      .win_done      (win_done),
      .min_height    (min_height),
      .closed_fig    (closed_fig),
      .done          (),
      .busy          (),
      .best_preset   (),
      .reason        (),
      .final_min     (),
      .lock_mask     (),
      .offsets       (),
      .windows       (),
      .handshakes    ()
  );

  // RECORDED METRIC AND ITS UPDATES
  wire [ 7:0] recorded_min = u_climber.recorded_min_q;
  wire [23:0] recorded_fig = u_climber.recorded_fig_q;
  wire        move_accept = u_climber.move_accept;
  wire        first_preset = u_climber.preset_take && !u_climber.measured_any_q;
  wire        preset_better = u_climber.preset_take && u_climber.measured_any_q;

  reg  [ 7:0] min_q;
  reg  [23:0] fig_q;
  reg         accept_q;
  reg         preset_better_q;
  reg         reload_q;  // run start or first preset: the metric may take any value

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_q           <= 8'd0;
      fig_q           <= 24'd0;
      accept_q        <= 1'b0;
      preset_better_q <= 1'b0;
      reload_q        <= 1'b1;
    end else begin
      min_q           <= recorded_min;
      fig_q           <= recorded_fig;
      accept_q        <= move_accept;
      preset_better_q <= preset_better;
      reload_q        <= (start && !abort) || first_preset;
    end
  end

  // LOCK LOSS WHILE A PRESET IS ONLY OFFERED
  wire        command_offered = u_climber.cmd_valid_q;
  wire        command_state = u_climber.state_q == u_climber.ST_COMMAND;
  wire        preset_waiting = command_offered && !cmd_ready &&
      (u_climber.cmd_type_q == CMD_PRESET);
  wire [ 3:0] lock_mask = u_climber.lock_mask_q;

  reg  [ 3:0] mask_q;
  reg         waiting_loss_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q         <= 4'd0;
      waiting_loss_q <= 1'b0;
    end else begin
      mask_q         <= lock_mask;
      waiting_loss_q <= lock_loss && preset_waiting;
    end
  end

  // MASK AND MARKED SETTINGS
  // Both are cleared only by a clear or by a start that finds every preset marked.
  wire        full_start = u_climber.mask_full_start;
  wire [ 3:0] mark_valid = {
    u_climber.g_mark[3].valid_q,
    u_climber.g_mark[2].valid_q,
    u_climber.g_mark[1].valid_q,
    u_climber.g_mark[0].valid_q
  };

  reg  [ 3:0] mark_valid_q;
  reg         clear_q;
  reg         full_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 4'd0;
      clear_q      <= 1'b0;
      full_start_q <= 1'b0;
    end else begin
      mark_valid_q <= mark_valid;
      clear_q      <= clear;
      full_start_q <= full_start;
    end
  end

  wire better = (recorded_min > min_q) ||
      ((recorded_min == 8'd0) && (min_q == 8'd0) && (recorded_fig < fig_q));
  wire same = (recorded_min == min_q) && (recorded_fig == fig_q);

  // PROPERTIES
  always @* begin
    if (rst_n && !first) begin
      // an accepted move raises the recorded metric
      if (accept_q) assert (better);
      if (preset_better_q) assert (better);

      // nothing else changes it, apart from a run start and the first preset
      if (!accept_q && !preset_better_q && !reload_q) assert (same);

      // a command is offered exactly in ST_COMMAND
      assert (command_offered == command_state);

      // a preset command not yet taken has had no handshake, so it marks nothing
      if (waiting_loss_q) assert ((lock_mask & ~mask_q) == 4'd0);

      // a clear empties the mask and the marked settings at once, whatever starts with it
      if (clear_q) assert ((lock_mask == 4'd0) && (mark_valid == 4'd0));

      // nothing else empties them, so both survive a restart
      if (!clear_q && !full_start_q) begin
        assert ((mask_q & ~lock_mask) == 4'd0);
        assert ((mark_valid_q & ~mark_valid) == 4'd0);
      end
    end
  end

endmodule
