module blt_climb_cover (
  input wire       clk,
  input wire       rst_n,
  input wire       done,
  input wire [1:0] reason,
  input wire       mark_write,
  input wire       mark_reject
);

  `include "blt_states.vh"

  // CLIMB END

  c_climb_converged : cover property (@(posedge clk) rst_n && done && reason == HCL_CONVERGED);
  c_climb_window_budget : cover property (@(posedge clk) rst_n && done && reason == HCL_WIN_BUDGET);
  c_climb_handshake_budget : cover property (@(posedge clk) rst_n && done && reason == HCL_HS_BUDGET);

  // MARKED SETTINGS

  c_climb_setting_marked : cover property (@(posedge clk) rst_n && mark_write);
  c_climb_move_rejected_by_mark : cover property (@(posedge clk) rst_n && mark_reject);

endmodule

bind blt_hill_climber blt_climb_cover u_blt_climb_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .done  (done),
    .reason(reason),
    .mark_write(mark_write),
    .mark_reject((state_q == ST_SCREEN) & move_blocked)
);
