// Reset synchronizer with asynchronous assertion and synchronous release.
module blt_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg stage1_q;
  // The released reset is also read as data (APB ready), which is safe
  // because it is a flop of the same clock.
  /* verilator lint_off SYNCASYNCNET */
  reg stage2_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
    end else begin
      stage1_q <= 1'b1;
      stage2_q <= stage1_q;
    end
  end

  assign rst_n_out = stage2_q;

endmodule
