module beq_mlsd_checker #(
    parameter int LANES = 112
) (
    gclk,
    y_level,
    y_isi
);

  `include "beq_defs.vh"

  localparam int TARGET_W = ((BEQ_LEVEL_W + 2 > BEQ_ISI_W + 1) ? BEQ_LEVEL_W + 2 : BEQ_ISI_W + 1) + 2;
  localparam int HALF_TARGETS = BEQ_STATES * BEQ_STATES / 2;
  localparam int TARGET_BUS_W = HALF_TARGETS * TARGET_W;

  input logic gclk;
  input logic [BEQ_LEVEL_W-1:0] y_level;
  input logic [BEQ_ISI_W-1:0] y_isi;

  // L*a + P*b for next amplitude a = -3, -1 and previous amplitude b
  function automatic logic [TARGET_BUS_W-1:0] targets_of(logic [BEQ_LEVEL_W-1:0] level,
                                                         logic [BEQ_ISI_W-1:0] isi);
    logic [TARGET_BUS_W-1:0] bus;
    for (int next = 0; next < BEQ_STATES / 2; next++) begin
      for (int previous = 0; previous < BEQ_STATES; previous++) begin
        int value = (2 * next - 3) * int'({1'b0, level}) + (2 * previous - 3) * int'($signed(isi));
        bus[(next*BEQ_STATES+previous)*TARGET_W+:TARGET_W] = value[TARGET_W-1:0];
      end
    end
    return bus;
  endfunction

  int edges = 0;

  always_ff @(posedge gclk) if (edges != BEQ_WINDOW) edges <= edges + 1;

  // ONE SET A WINDOW
  // Step s reads the samples of the word taken s + 1 edges ago (one more or
  // one less for the samples of its neighbours), so its branch unit must see
  // the targets of that word.
  for (genvar step = 0; step < BEQ_WINDOW; step++) begin : g_branch
    assert property (@(posedge gclk) edges > step |->
        beq_mlsd.g_step[step].target ==
            targets_of($past(y_level, step + 1), $past(y_isi, step + 1)))
    else $error("beq_mlsd: step %0d uses the targets of another word", step);
  end

endmodule
