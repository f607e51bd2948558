module blt_deframer_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         search_restart,
    input wire [223:0] afe_dec,
    input wire [  3:0] cfg_lock_good,
    input wire [  3:0] cfg_loss_bad
);

  localparam integer FRAME_GAP = 12;

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // DEFRAMER
  wire frame_good;
  wire frame_end;
  wire frame_pending;
  wire locked;
  wire lock_loss;

  blt_deframer u_deframer (
      .clk           (clk),
      .rst_n         (rst_n),
      .search_restart(search_restart),
      .afe_dec       (afe_dec),
      .cfg_lock_good (cfg_lock_good),
      .cfg_loss_bad  (cfg_loss_bad),
      .frame_good    (frame_good),
      .rx_req_field  (),
      .rx_sts_field  (),
      .frame_end     (frame_end),
      .frame_pending (frame_pending),
      .locked        (locked),
      .crc_error     (),
      .lock_loss     (lock_loss)
  );

  // FRAME RESULTS
  // The verdict of a frame is taken in the cycle before its frame-end pulse,
  // together with the state and the thresholds that judged it.
  reg       verdict_q;
  reg       candidate_q;
  reg       locked_q;
  reg       restart_q;
  reg       entered_q;
  reg [4:0] lock_limit_q;
  reg [4:0] loss_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= 1'b0;
      candidate_q  <= 1'b0;
      locked_q     <= 1'b0;
      restart_q    <= 1'b0;
      entered_q    <= 1'b0;
      lock_limit_q <= 5'd1;
      loss_limit_q <= 5'd1;
    end else begin
      verdict_q    <= u_deframer.frame_ok;
      candidate_q  <= frame_pending && !locked;
      locked_q     <= locked;
      restart_q    <= search_restart;
      entered_q    <= u_deframer.enter_candidate;
      lock_limit_q <= (cfg_lock_good == 4'd0) ? 5'd1 : {1'b0, cfg_lock_good};
      loss_limit_q <= (cfg_loss_bad == 4'd0) ? 5'd1 : {1'b0, cfg_loss_bad};
    end
  end

  // CONSECUTIVE GOOD AND BAD FRAMES
  // A new candidate clears the runs after the result that ended the old one.
  reg  [4:0] good_run_q;
  reg  [4:0] bad_run_q;
  reg  [3:0] gap_q;

  wire       candidate_end = frame_end && candidate_q;
  wire       locked_end = frame_end && locked_q;
  wire       lock_due = candidate_end && verdict_q && (good_run_q + 5'd1 >= lock_limit_q);
  wire       loss_due = locked_end && !verdict_q && (bad_run_q + 5'd1 >= loss_limit_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_run_q <= 5'd0;
      bad_run_q  <= 5'd0;
    end else if (restart_q || entered_q) begin
      good_run_q <= 5'd0;
      bad_run_q  <= 5'd0;
    end else begin
      if (candidate_end) begin
        good_run_q <= (verdict_q && good_run_q != 5'd31) ? good_run_q + 5'd1 : 5'd0;
      end
      if (locked_end) begin
        bad_run_q <= (!verdict_q && bad_run_q != 5'd31) ? bad_run_q + 5'd1 : 5'd0;
      end
      if (locked && !locked_q) begin
        bad_run_q <= 5'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= 4'd0;
    end else if (frame_end) begin
      gap_q <= FRAME_GAP - 1;
    end else if (gap_q != 4'd0) begin
      gap_q <= gap_q - 4'd1;
    end
  end

  // PROPERTIES
  always @* begin
    if (rst_n && !first) begin
      // lock only on the programmed number of good frames, and then at once
      if (locked && !locked_q) assert (lock_due);
      if (lock_due && !restart_q) assert (locked);

      // loss only on the programmed number of bad frames, and then at once
      if (locked_q && !locked && !restart_q) assert (loss_due);
      if (lock_loss) assert (loss_due);
      if (loss_due && !restart_q) assert (!locked && lock_loss);

      // fields only from a good frame in lock, frame ends a slot apart
      if (frame_good) assert (locked_end && verdict_q);
      if (frame_end) assert (gap_q == 4'd0);
    end
  end

endmodule
