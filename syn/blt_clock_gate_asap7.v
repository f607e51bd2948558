// Clock gate on the ASAP7 integrated clock-gate cell, in place of the latch model.
module blt_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_en,
    output wire gclk
);

  ICGx2_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_en),
      .GCLK(gclk)
  );

endmodule
