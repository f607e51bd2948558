module blt_deframer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        search_restart,
    input logic [ 3:0] cfg_lock_good,
    input logic [ 3:0] cfg_loss_bad,
    input logic        frame_good,
    input logic [15:0] rx_req_field,
    input logic [15:0] rx_sts_field,
    input logic        frame_end,
    input logic        frame_pending,
    input logic        locked,
    input logic        crc_error,
    input logic        lock_loss,
    input logic        frame_ok,        // verdict of the frame whose result is due
    input logic        enter_candidate
);

  localparam int SLOT = 12;

  // GOOD FRAMES SINCE THE CANDIDATE STARTED
  // The verdict and the state are kept from the cycle before each frame-end pulse.
  logic [4:0] good_run;
  logic [4:0] lock_limit_q;
  logic [4:0] loss_limit_q;
  logic       verdict_q;
  logic       candidate_q;
  logic       locked_q;
  logic       restart_q;
  logic       entered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= 1'b0;
      candidate_q  <= 1'b0;
      locked_q     <= 1'b0;
      restart_q    <= 1'b0;
      entered_q    <= 1'b0;
      lock_limit_q <= 5'd1;
      loss_limit_q <= 5'd1;
    end else begin
      verdict_q    <= frame_ok;
      candidate_q  <= frame_pending && !locked;
      locked_q     <= locked;
      restart_q    <= search_restart;
      entered_q    <= enter_candidate;
      lock_limit_q <= (cfg_lock_good == 4'd0) ? 5'd1 : {1'b0, cfg_lock_good};
      loss_limit_q <= (cfg_loss_bad == 4'd0) ? 5'd1 : {1'b0, cfg_loss_bad};
    end
  end

  // CONSECUTIVE RESULTS IN CANDIDATE AND IN LOCK
  // A new candidate clears both runs after the result that ended the old one.
  logic [4:0] good_result_run;
  logic [4:0] bad_result_run;

  wire candidate_end = frame_end && candidate_q;
  wire locked_end = frame_end && locked_q;
  wire lock_due = candidate_end && verdict_q && good_result_run + 5'd1 >= lock_limit_q;
  wire loss_due = locked_end && !verdict_q && bad_result_run + 5'd1 >= loss_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_result_run <= 5'd0;
      bad_result_run  <= 5'd0;
    end else if (restart_q || entered_q) begin
      good_result_run <= 5'd0;
      bad_result_run  <= 5'd0;
    end else begin
      if (candidate_end) begin
        good_result_run <= (verdict_q && good_result_run != 5'd31) ? good_result_run + 5'd1 : 5'd0;
      end
      if (locked_end) begin
        bad_result_run <= (!verdict_q && bad_result_run != 5'd31) ? bad_result_run + 5'd1 : 5'd0;
      end
      if (locked && !locked_q) begin
        bad_result_run <= 5'd0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_run <= 5'd0;
    end else if (search_restart || enter_candidate) begin
      good_run <= 5'd0;
    end else if (frame_end && candidate_q) begin
      good_run <= verdict_q ? good_run + 5'd1 : 5'd0;
    end
  end

  // OUTPUT RELATIONS
  a_good_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) frame_good |-> frame_end && locked);

  a_crc_error_is_result :
  assert property (@(posedge clk) disable iff (!rst_n) crc_error |-> frame_end && !frame_good);

  a_loss_is_result :
  assert property (@(posedge clk) disable iff (!rst_n) lock_loss |-> frame_end && !locked);

  a_locked_pending :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> frame_pending);

  a_fields_on_good :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_good |-> $stable(
      rx_req_field
  ) && $stable(
      rx_sts_field
  ));

  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_restart |=> !frame_pending && !frame_end);

  // FRAME-END TIMING
  a_end_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |=> !frame_end [* SLOT - 1]);

  a_end_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end && frame_pending ##1 frame_pending [* SLOT] |-> frame_end);

  a_first_end :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      frame_pending
  ) |-> !frame_end [* SLOT - 1]);

  // LOCK
  a_lock_after_good :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      locked
  ) |-> frame_end && candidate_q && verdict_q && (good_run + 5'd1 >= lock_limit_q));

  a_lock_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) lock_due && !restart_q |-> locked);

  a_lock_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) locked && !locked_q |-> lock_due);

  // LOSS
  a_loss_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_due && !restart_q |-> !locked && lock_loss);

  a_loss_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked_q && !locked && !restart_q |-> loss_due);

  a_loss_pulse_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) lock_loss |-> loss_due);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {frame_good, frame_end, frame_pending, locked, crc_error, lock_loss}
  ));

endmodule

bind blt_deframer blt_deframer_checker u_blt_deframer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .search_restart (search_restart),
    .cfg_lock_good  (cfg_lock_good),
    .cfg_loss_bad   (cfg_loss_bad),
    .frame_good     (frame_good),
    .rx_req_field   (rx_req_field),
    .rx_sts_field   (rx_sts_field),
    .frame_end      (frame_end),
    .frame_pending  (frame_pending),
    .locked         (locked),
    .crc_error      (crc_error),
    .lock_loss      (lock_loss),
    .frame_ok       (frame_ok),
    .enter_candidate(enter_candidate)
);
