module blt_framer_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] cap_mode,
    input logic [223:0] ser_tx_sym,
    input logic         tx_mission,
    input logic         gate_enable,
    input logic         framing_q,
    input logic         starting_q,
    input logic [  3:0] word_q
);

  localparam logic [3:0] LAST_WORD = 4'd11;
  localparam logic [1:0] MODE_TRAIN = 2'd1;

  // MUX SWITCHES AT FRAME BOUNDARIES
  a_mux_to_framer_at_word0 :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      framing_q
  ) |-> word_q == 4'd0 && $past(
      starting_q
  ));

  a_mux_to_pcs_after_word11 :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      framing_q
  ) |-> $past(
      word_q
  ) == LAST_WORD && $past(
      cap_mode
  ) != MODE_TRAIN);

  a_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      framing_q && word_q != LAST_WORD |=> framing_q && word_q == $past(
      word_q
  ) + 4'd1);

  a_frame_repeats_in_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      framing_q && word_q == LAST_WORD && cap_mode == MODE_TRAIN |=> framing_q && word_q == 4'd0);

  a_start_on_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      !framing_q && !starting_q && cap_mode == MODE_TRAIN |=> starting_q ##1 framing_q);

  // GATE AND MISSION FLAG
  a_gate_closed_only_on_pcs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable |-> !framing_q && !starting_q && tx_mission);

  a_gate_open_before_framer :
  assert property (@(posedge clk) disable iff (!rst_n) starting_q |-> gate_enable);

  // The first edge out of reset still shows the reset value, so the check
  // starts from the second.
  a_mission_follows_mux :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> tx_mission == !$past(
      framing_q
  ));

  a_steady_pcs_gated :
  assert property (@(posedge clk) disable iff (!rst_n) tx_mission && $past(
      tx_mission
  ) && !framing_q && !starting_q |-> !gate_enable);

  // RESET WORD
  // Checked from the second edge in reset, because a simulator that starts at
  // 0 gives the reset no falling edge before the first clock.
  logic reset_seen = 1'b0;  // also under a random initial state

  always_ff @(posedge clk) reset_seen <= !rst_n;

  a_reset_level0 :
  assert property (@(posedge clk) !rst_n && reset_seen |-> ser_tx_sym == '0 && !tx_mission);

endmodule

bind blt_framer blt_framer_checker u_blt_framer_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cap_mode   (cap_mode),
    .ser_tx_sym (ser_tx_sym),
    .tx_mission (tx_mission),
    .gate_enable(gate_enable),
    .framing_q  (framing_q),
    .starting_q (starting_q),
    .word_q     (word_q)
);
