// Parallel CRC-16 of the request and status fields.
module blt_crc16 (
    input  wire [31:0] data,
    output wire [15:0] crc
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = 32;

  // SERIAL RECURRENCE, UNROLLED
  // The loop unrolls into a fixed XOR network of depth about five.
  reg     [15:0] remainder;
  reg            feedback;
  integer        bit_index;

  always @(*) begin
    remainder = CRC_SEED;
    for (bit_index = DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback  = remainder[15] ^ data[bit_index];
      remainder = {remainder[14:0], 1'b0} ^ (CRC_POLY & {16{feedback}});
    end
  end

  assign crc = remainder;

endmodule
