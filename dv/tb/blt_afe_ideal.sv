`timescale 1ps / 1fs

module blt_afe_ideal (
  input  wire          clk,
  input  wire          rst_n,
  input  wire  [223:0] tx_sym,
  input  wire  [27:0]  coef,
  input  wire  [6:0]   dac_code,
  output reg   [223:0] dec,
  output reg   [111:0] err
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec <= '0;
      err <= '0;
    end else begin
      for (int l = 0; l < 112; l++) begin
        logic [1:0] gray;
        logic [1:0] level;
        int         amplitude;
        gray = tx_sym[2*l +: 2];
        level = {gray[1], gray[1] ^ gray[0]};
        amplitude = 2 * int'(level) - 3;
        dec[2*l +: 2] <= level;
        err[l] <= (amplitude * 16 > int'($signed(dac_code)));
      end
    end
  end

endmodule
