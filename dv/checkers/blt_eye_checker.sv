module blt_eye_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        win_start,
    input logic        win_abort,
    input logic        win_busy,
    input logic        win_done,
    input logic [ 6:0] dac_code,
    input logic [23:0] heights,
    input logic [ 7:0] min_height,
    input logic [ 1:0] worst_eye,
    input logic [23:0] closed_fig,
    input logic [41:0] edges,
    input logic [13:0] group_enable,
    input logic [13:0] lane_mask_q,
    input logic        tick,
    input logic        tree_enable,
    input logic        step_done,
    input logic [ 3:0] valid_q
);

  function automatic logic [7:0] height_of(input logic [6:0] upper, input logic [6:0] lower);
    int difference;
    difference = int'($signed(upper)) - int'($signed(lower));
    return (difference < 0) ? 8'd0 : 8'(difference);
  endfunction

  logic [7:0] height0;
  logic [7:0] height1;
  logic [7:0] height2;
  logic [7:0] least;
  logic [1:0] lowest_index;

  assign height0 = heights[7:0];
  assign height1 = heights[15:8];
  assign height2 = heights[23:16];
  assign least = (height0 <= height1 && height0 <= height2) ? height0 :
      (height1 <= height2) ? height1 : height2;
  assign lowest_index = (height0 == least) ? 2'd0 : (height1 == least) ? 2'd1 : 2'd2;

  // WINDOW HANDSHAKE
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) win_done |=> !win_done);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) win_done |-> !win_busy && $past(win_busy));

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) win_start && !win_busy && !win_abort |=>
      win_busy);

  a_busy_ends_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      win_busy
  ) |-> win_done || $past(
      win_abort
  ));

  // ABORT
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) win_abort |=> !win_busy && !win_done &&
      group_enable == 14'd0 && !tree_enable && valid_q == 4'd0);

  a_abort_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) win_abort |=> $stable(
      {dac_code, heights, min_height, worst_eye, closed_fig, edges}
  ));

  // CODE CHANGES ONLY BETWEEN DWELLS
  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      dac_code
  ) |-> $past(
      step_done || (win_start && !win_busy)
  ));

  // GATING
  a_group_masked :
  assert property (@(posedge clk) disable iff (!rst_n) (group_enable & ~lane_mask_q) == 14'd0);

  a_group_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !win_busy |-> group_enable == 14'd0);

  a_enable_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) (|group_enable) || tree_enable |-> tick);

  a_tree_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tree_enable |-> |valid_q);

  // RESULTS
  a_heights :
  assert property (@(posedge clk) disable iff (!rst_n) win_done |-> height0 == height_of(
      edges[6:0], edges[13:7]
  ) && height1 == height_of(
      edges[20:14], edges[27:21]
  ) && height2 == height_of(
      edges[34:28], edges[41:35]
  ));

  a_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) win_done |->
      min_height == least && worst_eye == lowest_index);

  a_closed_open_eye :
  assert property (@(posedge clk) disable iff (!rst_n) win_done && min_height != 8'd0 |->
      closed_fig == 24'd0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {win_busy, win_done, dac_code, group_enable, tree_enable}
  ));

endmodule

bind blt_eye_monitor blt_eye_checker u_blt_eye_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .win_start   (win_start),
    .win_abort   (win_abort),
    .win_busy    (win_busy),
    .win_done    (win_done),
    .dac_code    (dac_code),
    .heights     (heights),
    .min_height  (min_height),
    .worst_eye   (worst_eye),
    .closed_fig  (closed_fig),
    .edges       (edges),
    .group_enable(group_enable),
    .lane_mask_q (lane_mask_q),
    .tick        (tick),
    .tree_enable (tree_enable),
    .step_done   (step_done),
    .valid_q     (valid_q)
);
