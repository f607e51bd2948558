// Supervisor state edges, restart bookkeeping and slot timing.
module blt_supervisor_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic [7:0] restart_count,
    input logic [3:0] cfg_max_restarts,
    input logic       slot_tick,
    input logic       train_start,
    input logic       train_blind,
    input logic       go_idle,
    input logic       mission,
    input logic       local_ready,
    input logic       mission_entered,
    input logic       failed_entered,
    input logic       restart_pulse
);

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LEGAL EDGES
  logic [2:0] state_d;
  logic       edge_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_d <= SUP_IDLE;
    end else begin
      state_d <= state;
    end
  end

  always_comb begin
    edge_ok = 1'b0;
    case (state_d)
      SUP_IDLE: edge_ok = (state == SUP_IDLE) || (state == SUP_TRAIN);
      SUP_TRAIN:
      edge_ok = (state == SUP_TRAIN) || (state == SUP_LOCAL_DONE) ||
          (state == SUP_IDLE) || (state == SUP_FAILED);
      SUP_LOCAL_DONE:
      edge_ok = (state == SUP_LOCAL_DONE) || (state == SUP_WAIT) || (state == SUP_TRAIN) ||
          (state == SUP_IDLE) || (state == SUP_FAILED);
      SUP_WAIT:
      edge_ok = (state == SUP_WAIT) || (state == SUP_MISSION) || (state == SUP_TRAIN) ||
          (state == SUP_IDLE) || (state == SUP_FAILED);
      SUP_MISSION:
      edge_ok = (state == SUP_MISSION) || (state == SUP_TRAIN) ||
          (state == SUP_IDLE) || (state == SUP_FAILED);
      SUP_FAILED: edge_ok = (state == SUP_FAILED) || (state == SUP_TRAIN) || (state == SUP_IDLE);
      default: edge_ok = 1'b0;
    endcase
  end

  assert property (@(posedge clk) disable iff (!rst_n) edge_ok)
  else $error("supervisor: illegal edge %0d -> %0d", state_d, state);

  assert property (@(posedge clk) disable iff (!rst_n) state <= SUP_FAILED)
  else $error("supervisor: state code %0d outside the table", state);

  // Every arrival in training comes with a training start.
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == SUP_TRAIN) && (state_d != SUP_TRAIN) |-> train_start)
  else $error("supervisor: training entered without a start pulse");

  assert property (@(posedge clk) disable iff (!rst_n) train_start |-> state == SUP_TRAIN)
  else $error("supervisor: start pulse outside training");

  assert property (@(posedge clk) disable iff (!rst_n) train_blind |-> train_start)
  else $error("supervisor: blind recovery without a training start");

  // RESTART BOOKKEEPING
  // The supervisor compares the count with MAX_RESTARTS only at a restart, so a
  // limit written below the count leaves it above until the next restart or start.
  logic       counting;
  logic       above_limit;
  logic [7:0] count_d;
  logic [3:0] limit_d;
  logic       limit_drop;
  logic       limit_lowered_q;

  assign counting    = (state != SUP_IDLE) && (state != SUP_FAILED);
  assign above_limit = restart_count > {4'd0, cfg_max_restarts};
  assign limit_drop  = counting && (cfg_max_restarts < limit_d) && above_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_d         <= 8'd0;
      limit_d         <= 4'd0;
      limit_lowered_q <= 1'b0;
    end else begin
      count_d <= restart_count;
      limit_d <= cfg_max_restarts;
      if (limit_drop) begin
        limit_lowered_q <= 1'b1;
      end else if (restart_pulse || train_start) begin
        limit_lowered_q <= 1'b0;
      end
    end
  end

  // Idle and failed keep the count of the last restart until START.
  assert property (@(posedge clk) disable iff (!rst_n)
      counting && !limit_drop && !limit_lowered_q |-> !above_limit)
  else
    $error("supervisor: restart count %0d above the limit outside idle and failed", restart_count);

  // The restart was decided against the limit of the cycle before its pulse.
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_pulse && (state != SUP_FAILED) |-> restart_count <= {4'd0, limit_d})
  else $error("supervisor: restart past the limit did not fail");

  // No restart is counted in idle. The count holds from the STOP that enters
  // idle, and the start that leaves idle can only clear it.
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == SUP_IDLE) || (state_d == SUP_IDLE) |->
      (restart_count == count_d) || ((state != SUP_IDLE) && (restart_count == 8'd0)))
  else $error("supervisor: restart count changed in idle");

  assert property (@(posedge clk) disable iff (!rst_n) failed_entered |-> state == SUP_FAILED)
  else $error("supervisor: failed pulse outside failed");

  assert property (@(posedge clk) disable iff (!rst_n) failed_entered |-> restart_pulse)
  else $error("supervisor: failed entered without a restart");

  // MODE OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n) mission == (state == SUP_MISSION))
  else $error("supervisor: mission flag disagrees with the state");

  assert property (@(posedge clk) disable iff (!rst_n)
      local_ready == ((state == SUP_LOCAL_DONE) || (state == SUP_WAIT) || (state == SUP_MISSION)))
  else $error("supervisor: READY disagrees with the state");

  assert property (@(posedge clk) disable iff (!rst_n)
      mission_entered |-> (state == SUP_MISSION) && (state_d == SUP_WAIT))
  else $error("supervisor: mission entered other than from wait");

  assert property (@(posedge clk) disable iff (!rst_n)
      go_idle |-> (state == SUP_IDLE) || (state == SUP_FAILED))
  else $error("supervisor: go-idle pulse outside idle or failed");

  // SLOT TICK
  assert property (@(posedge clk) disable iff (!rst_n) slot_tick |=> !slot_tick [* 11] ##1 slot_tick)
  else $error("supervisor: slot tick not every 12 cycles");

endmodule

bind blt_supervisor blt_supervisor_checker u_supervisor_checker (.*);
