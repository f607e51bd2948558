// APB3 response rules, interrupt status and the software request gate.
module blt_regs_config_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr
);

  // APB RESPONSE
  assert property (@(posedge clk) pslverr |-> psel && penable)
  else $error("registers: PSLVERR outside an access phase");

  assert property (@(posedge clk) pslverr |-> pready)
  else $error("registers: PSLVERR while PREADY is low");

  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("registers: PREADY high in reset");

  assert property (@(posedge clk) rst_n |-> pready)
  else $error("registers: PREADY low outside reset");

endmodule

module blt_regs_status_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       irq,
    input logic [7:0] irq_status_q,
    input logic [7:0] irq_enable_q,
    input logic [7:0] irq_set,
    input logic       sw_busy_q,
    input logic       sw_cmd_valid,
    input logic [2:0] sup_state,
    input logic       eye_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // INTERRUPTS
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != 8'd0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ))
  else $error("registers: a hardware set was lost");

  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("registers: irq is not the registered status");

  // SOFTWARE PATHS
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sw_busy_q
  ) |-> $past(
      sup_state == SUP_IDLE
  ))
  else $error("registers: software request accepted outside idle");

  assert property (@(posedge clk) disable iff (!rst_n) sw_cmd_valid |-> sw_busy_q)
  else $error("registers: software command offered without busy");

  assert property (@(posedge clk) disable iff (!rst_n) eye_start |-> $past(sup_state == SUP_IDLE))
  else $error("registers: eye start accepted outside idle");

endmodule

bind blt_regs_config blt_regs_config_checker u_config_checker (.*);
bind blt_regs_status blt_regs_status_checker u_status_checker (.*);
