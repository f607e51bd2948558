// Room of the integrator below a limit after a step, limit - step - integrator - borrow.
module beq_adapt_room #(
    parameter integer WIDTH = 15
) (
    limit,
    step,
    integ,
    borrow,
    room
);

  localparam integer LOW_W = WIDTH / 2;
  localparam integer HIGH_W = WIDTH - LOW_W;

  input wire [WIDTH-1:0] limit;
  input wire [WIDTH-1:0] step;
  input wire [WIDTH-1:0] integ;
  input wire borrow;
  output wire [WIDTH-1:0] room;

  // CARRY-SAVE LAYER
  // limit - step - integ - borrow = limit + ~step + ~integ + 2 - borrow. One
  // row of full adders leaves two words, the second with a free bit 0 for
  // one of the two, and the borrow's complement enters the add as its carry.
  wire [WIDTH-1:0] step_inverted = ~step;
  wire [WIDTH-1:0] integ_inverted = ~integ;
  (* keep *) wire [WIDTH-1:0] parity = limit ^ step_inverted ^ integ_inverted;
  (* keep *) wire [WIDTH-2:0] majority = (limit[WIDTH-2:0] & step_inverted[WIDTH-2:0]) |
      (limit[WIDTH-2:0] & integ_inverted[WIDTH-2:0]) | (step_inverted[WIDTH-2:0] & integ_inverted[WIDTH-2:0]);
  wire [WIDTH-1:0] carries = {majority, 1'b1};

  // CARRY-SELECT ADD
  // The upper half is added for both carries out of the lower half, which
  // then only picks one. The halves are kept, because synthesis would
  // otherwise build one ripple chain over the whole width.
  (* keep *) wire [LOW_W:0] low = {1'b0, parity[LOW_W-1:0]} + {1'b0, carries[LOW_W-1:0]} + {{LOW_W{1'b0}}, ~borrow};
  (* keep *) wire [HIGH_W-1:0] high = parity[WIDTH-1:LOW_W] + carries[WIDTH-1:LOW_W];
  (* keep *) wire [HIGH_W-1:0] high_carried = parity[WIDTH-1:LOW_W] + carries[WIDTH-1:LOW_W] + 1'b1;

  assign room = {low[LOW_W] ? high_carried : high, low[LOW_W-1:0]};

endmodule
