module blt_climb_cover (
  input wire       clk,
  input wire       rst_n,
  input wire       done,
  input wire [1:0] reason
);

  `include "blt_states.vh"

  // CLIMB END

  c_climb_converged : cover property (@(posedge clk) rst_n && done && reason == HCL_CONVERGED);
  c_climb_window_budget : cover property (@(posedge clk) rst_n && done && reason == HCL_WIN_BUDGET);
  c_climb_handshake_budget : cover property (@(posedge clk) rst_n && done && reason == HCL_HS_BUDGET);

endmodule

bind blt_hill_climber blt_climb_cover u_blt_climb_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .done  (done),
    .reason(reason)
);
