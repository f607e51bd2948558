// APB3 response rules, interrupt status and the software request and eye start paths.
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

module blt_eye_start_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic        pslverr,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        sw_start,
    input logic        hcl_start,
    input logic        bg_start,
    input logic        monitor_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "blt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic accepted;

  assign accepted = psel && penable && pwrite && pready && !pslverr &&
      ({paddr[11:2], 2'b00} == REG_EYE_CMD) && pwdata[0];

  // SOFTWARE EYE START
  assert property (@(posedge clk) disable iff (!rst_n) accepted |=> sw_start && monitor_start)
  else $error("registers: an accepted EYE_CMD START started no window");

  assert property (@(posedge clk) disable iff (!rst_n) sw_start |-> !hcl_start && !bg_start)
  else $error("registers: another eye window start in the cycle of a software start");

endmodule

bind blt_regs_config blt_regs_config_checker u_config_checker (.*);
bind blt_regs_status blt_regs_status_checker u_status_checker (.*);
bind blt_top blt_eye_start_checker u_blt_eye_start_checker (
    .clk          (rx_clk),
    .rst_n        (rx_rst_sync_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .pslverr      (pslverr),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .sw_start     (blt_reg_eye_start),
    .hcl_start    (u_rx_glue.start_hcl),
    .bg_start     (u_rx_glue.start_bg),
    .monitor_start(u_eye_monitor.start)
);
