// Training supervisor with slot timers, restart decisions and the hand-over to mission mode.
module blt_supervisor (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cdr_lock,
    input  wire        link_fault,
    input  wire        ctrl_start,
    input  wire        ctrl_restart,
    input  wire        ctrl_stop,
    input  wire        cfg_auto,
    input  wire        cfg_climb_en,
    input  wire        cfg_fault_en,
    input  wire [ 3:0] cfg_max_restarts,
    input  wire [15:0] cfg_train_timeout,
    input  wire [15:0] cfg_lock_timeout,
    input  wire [15:0] cfg_done_timeout,
    input  wire [ 7:0] cfg_wait_slots,
    input  wire [15:0] cfg_fault_slots,
    input  wire        dfr_locked,
    input  wire        dfr_lock_loss,
    input  wire        frame_good,
    input  wire [15:0] rx_sts_field,
    input  wire        req_fail,
    input  wire        req_init_done,
    input  wire        hcl_done,
    input  wire        tx_ready,
    output wire        slot_tick,
    output wire [ 2:0] state,
    output wire [ 2:0] last_cause,
    output wire [ 7:0] restart_count,
    output wire        train_start,
    output wire        train_blind,
    output wire        go_idle,
    output wire        local_ready,
    output wire [ 1:0] mode,
    output wire        mission,
    output wire        partner_ready_seen,
    output wire        mission_entered,
    output wire        failed_entered,
    output wire        restart_pulse
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TRAIN_UNIT_W = TRAIN_TIMER_UNIT_LOG2;  // slots per training-timer unit, log2
  localparam [3:0] SLOT_LAST = SLOT_CYCLES[3:0] - 4'd1;

  // SLOT TICK
  reg [3:0] slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 4'd0;
    end else if (slot_q == SLOT_LAST) begin
      slot_q <= 4'd0;
    end else begin
      slot_q <= slot_q + 4'd1;
    end
  end

  assign slot_tick = (slot_q == SLOT_LAST);

  // STATE AND TIMER REGISTERS
  reg  [ SUP_STATE_W-1:0] state_q;
  reg  [ SUP_STATE_W-1:0] state_next;
  reg  [     CAUSE_W-1:0] cause_q;
  reg  [             7:0] count_q;
  reg  [     TIMER_W-1:0] lock_count_q;
  reg                     was_locked_q;  // locked since the last training start
  reg  [TRAIN_UNIT_W-1:0] train_slot_q;
  reg  [     TIMER_W-1:0] train_count_q;
  reg  [     TIMER_W-1:0] phase_count_q;  // local done, wait and link-fault slots
  reg                     tx_ready_q;
  reg                     seen_q;
  reg                     train_start_q;
  reg                     train_settle_q;  // second cycle of a training start
  reg                     train_blind_q;
  reg                     go_idle_q;
  reg                     mission_q;
  reg                     local_ready_q;
  reg                     mission_entered_q;
  reg                     failed_entered_q;
  reg                     restart_pulse_q;

  wire                    in_idle;
  wire                    in_train;
  wire                    in_local_done;
  wire                    in_wait;
  wire                    in_mission;
  wire                    in_failed;

  assign in_idle       = (state_q == SUP_IDLE);
  assign in_train      = (state_q == SUP_TRAIN);
  assign in_local_done = (state_q == SUP_LOCAL_DONE);
  assign in_wait       = (state_q == SUP_WAIT);
  assign in_mission    = (state_q == SUP_MISSION);
  assign in_failed     = (state_q == SUP_FAILED);

  // COMMANDS
  // STOP wins over RESTART and RESTART over START.
  wire cmd_stop;
  wire cmd_restart;
  wire cmd_start;

  assign cmd_stop    = ctrl_stop;
  assign cmd_restart = ctrl_restart & ~ctrl_stop;
  assign cmd_start   = ctrl_start & ~ctrl_restart & ~ctrl_stop;

  // TIMER EXPIRY
  // A timer of N slots expires on the Nth slot tick after it was cleared, and
  // a value of 0 acts as 1. The lock timer stops for good at the first lock
  // of a training attempt.
  wire train_unit_tick;
  wire lock_expire;
  wire train_expire;
  wire done_expire;
  wire wait_expire;
  wire fault_expire;

  assign train_unit_tick = slot_tick & (&train_slot_q);
  assign lock_expire = in_train & ~was_locked_q & ~dfr_locked & slot_tick &
      ({1'b0, lock_count_q} + 17'd1 >= {1'b0, cfg_lock_timeout});
  assign train_expire = in_train & train_unit_tick &
      ({1'b0, train_count_q} + 17'd1 >= {1'b0, cfg_train_timeout});
  assign done_expire = in_local_done & slot_tick &
      ({1'b0, phase_count_q} + 17'd1 >= {1'b0, cfg_done_timeout});
  assign wait_expire = in_wait & slot_tick &
      ({1'b0, phase_count_q} + 17'd1 >= {9'd0, cfg_wait_slots});
  assign fault_expire = in_mission & cfg_fault_en & link_fault & slot_tick &
      ({1'b0, phase_count_q} + 17'd1 >= {1'b0, cfg_fault_slots});

  // RESTART CAUSES
  // Causes are taken in table order with software first, so one restart is
  // counted per cycle and the highest cause is recorded. An engine failure
  // before any lock counts as lock not acquired, so it gets a blind pass.
  wire               tx_reset_seen;
  wire               partner_ready;
  wire               partner_not_ready;
  wire               training_done;
  reg                restart;
  reg  [CAUSE_W-1:0] restart_cause;

  assign tx_reset_seen = tx_ready_q & ~tx_ready;
  assign partner_ready = frame_good & rx_sts_field[STS_READY_BIT];
  assign partner_not_ready = frame_good & ~rx_sts_field[STS_READY_BIT];
  // The engine and the climber report the previous training for up to two
  // cycles after a start, so their done flags are ignored until then.
  assign training_done = ~train_start_q & ~train_settle_q &
      (cfg_climb_en ? hcl_done : req_init_done);

  always @(*) begin
    restart       = 1'b0;
    restart_cause = CAUSE_NONE;
    if (in_train || in_local_done || in_wait || in_mission) begin
      if (cmd_restart) begin
        restart       = 1'b1;
        restart_cause = CAUSE_SOFTWARE;
      end else if (in_train && req_fail) begin
        restart       = 1'b1;
        restart_cause = (was_locked_q || dfr_locked) ? CAUSE_REQ_FAIL : CAUSE_NO_LOCK;
      end else if (lock_expire) begin
        restart       = 1'b1;
        restart_cause = CAUSE_NO_LOCK;
      end else if (in_train && dfr_lock_loss) begin
        restart       = 1'b1;
        restart_cause = CAUSE_LOCK_LOSS;
      end else if (train_expire) begin
        restart       = 1'b1;
        restart_cause = CAUSE_TIMER;
      end else if (done_expire && !partner_ready) begin
        restart       = 1'b1;
        restart_cause = CAUSE_TIMER;
      end else if (in_wait && partner_not_ready) begin
        restart       = 1'b1;
        restart_cause = CAUSE_PARTNER;
      end else if (fault_expire) begin
        restart       = 1'b1;
        restart_cause = CAUSE_PARTNER;
      end else if (!in_mission && tx_reset_seen) begin
        restart       = 1'b1;
        restart_cause = CAUSE_TX_RESET;
      end
    end
  end

  // NEXT STATE
  wire       start;
  wire [8:0] count_plus;
  wire       over_limit;

  assign start = (in_idle && (cmd_start || (cfg_auto && cdr_lock))) || (in_failed && cmd_start);
  assign count_plus = {1'b0, count_q} + 9'd1;
  assign over_limit = (count_plus > {5'd0, cfg_max_restarts});

  always @(*) begin
    state_next = state_q;
    if (cmd_stop) begin
      state_next = SUP_IDLE;
    end else if (start) begin
      state_next = SUP_TRAIN;
    end else if (restart) begin
      state_next = over_limit ? SUP_FAILED : SUP_TRAIN;
    end else begin
      case (state_q)
        SUP_TRAIN: begin
          if (training_done) begin
            state_next = SUP_LOCAL_DONE;
          end
        end
        SUP_LOCAL_DONE: begin
          if (partner_ready) begin
            state_next = SUP_WAIT;
          end
        end
        SUP_WAIT: begin
          if (wait_expire) begin
            state_next = SUP_MISSION;
          end
        end
        default: begin
          state_next = state_q;
        end
      endcase
    end
  end

  wire enter_train;
  wire enter_failed;
  wire new_phase;

  assign enter_train  = ~cmd_stop & (start | (restart & ~over_limit));
  assign enter_failed = ~cmd_stop & ~start & restart & over_limit;
  assign new_phase    = (state_next != state_q) | enter_train;

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= SUP_IDLE;
      cause_q           <= CAUSE_NONE;
      count_q           <= 8'd0;
      train_start_q     <= 1'b0;
      train_settle_q    <= 1'b0;
      train_blind_q     <= 1'b0;
      go_idle_q         <= 1'b0;
      mission_q         <= 1'b0;
      local_ready_q     <= 1'b0;
      mission_entered_q <= 1'b0;
      failed_entered_q  <= 1'b0;
      restart_pulse_q   <= 1'b0;
      tx_ready_q        <= 1'b0;
    end else begin
      state_q <= state_next;
      tx_ready_q <= tx_ready;
      train_start_q <= enter_train;
      train_settle_q <= train_start_q;
      train_blind_q <= enter_train & ~start &
          ((restart_cause == CAUSE_NO_LOCK) | (restart_cause == CAUSE_LOCK_LOSS));
      go_idle_q <= cmd_stop | enter_failed;
      mission_q <= (state_next == SUP_MISSION);
      local_ready_q <= (state_next == SUP_LOCAL_DONE) | (state_next == SUP_WAIT) |
          (state_next == SUP_MISSION);
      mission_entered_q <= (state_next == SUP_MISSION) & ~in_mission;
      failed_entered_q <= enter_failed;
      restart_pulse_q <= ~cmd_stop & ~start & restart;

      if (!cmd_stop && start) begin
        count_q <= 8'd0;
      end else if (!cmd_stop && restart) begin
        cause_q <= restart_cause;
        if (count_q != 8'hFF) begin
          count_q <= count_plus[7:0];
        end
      end
    end
  end

  // TIMERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_count_q  <= {TIMER_W{1'b0}};
      was_locked_q  <= 1'b0;
      train_slot_q  <= {TRAIN_UNIT_W{1'b0}};
      train_count_q <= {TIMER_W{1'b0}};
      phase_count_q <= {TIMER_W{1'b0}};
    end else begin
      if (enter_train) begin
        was_locked_q <= 1'b0;
      end else if (in_train && dfr_locked) begin
        was_locked_q <= 1'b1;
      end

      if (enter_train) begin
        lock_count_q  <= {TIMER_W{1'b0}};
        train_slot_q  <= {TRAIN_UNIT_W{1'b0}};
        train_count_q <= {TIMER_W{1'b0}};
      end else if (in_train && slot_tick) begin
        if (!was_locked_q && !dfr_locked && !(&lock_count_q)) begin
          lock_count_q <= lock_count_q + 1'b1;
        end
        train_slot_q <= train_slot_q + 1'b1;
        if (train_unit_tick && !(&train_count_q)) begin
          train_count_q <= train_count_q + 1'b1;
        end
      end

      // The local-done timer restarts on every good frame, so it ends local
      // done only when the partner has stopped framing.
      if (new_phase || (in_mission && !link_fault) || (in_local_done && frame_good)) begin
        phase_count_q <= {TIMER_W{1'b0}};
      end else if (slot_tick && !(&phase_count_q)) begin
        phase_count_q <= phase_count_q + 1'b1;
      end
    end
  end

  // PARTNER READY SEEN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (enter_train || (state_next == SUP_IDLE) || (state_next == SUP_FAILED)) begin
      seen_q <= 1'b0;
    end else if (partner_ready && (in_train || in_local_done || in_wait)) begin
      seen_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign state              = state_q;
  assign last_cause         = cause_q;
  assign restart_count      = count_q;
  assign train_start        = train_start_q;
  assign train_blind        = train_blind_q;
  assign go_idle            = go_idle_q;
  assign local_ready        = local_ready_q;
  assign mode               = mission_q ? MODE_MISSION : MODE_TRAIN;
  assign mission            = mission_q;
  assign partner_ready_seen = seen_q;
  assign mission_entered    = mission_entered_q;
  assign failed_entered     = failed_entered_q;
  assign restart_pulse      = restart_pulse_q;

endmodule
