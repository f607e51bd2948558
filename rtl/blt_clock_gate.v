// Latch-based clock gate, replaced by the library's integrated clock gate in synthesis.
module blt_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_en,
    output wire gclk
);

  reg enable_latch;

  // The latch is intended: it holds the enable while the clock is high so
  // that the gated clock never glitches.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latch = enable | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & enable_latch;

endmodule
