// Request engine: one outstanding coefficient request towards the partner.
module blt_req_engine (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        slot_tick,
    input  wire        frame_good,
    input  wire [15:0] rx_sts_field,
    input  wire        start_init,
    input  wire        start_blind,
    input  wire        go_idle,
    input  wire        cmd_valid,
    input  wire [ 1:0] cmd_type,
    input  wire [ 1:0] cmd_tap,
    input  wire [ 1:0] cmd_preset,
    output wire        cmd_ready,
    output wire        res_valid,
    output wire [ 2:0] res_code,
    output wire [15:0] tx_req_field,
    output wire [ 2:0] state,
    output wire        init_done,
    output wire        busy,
    output wire        fail,
    output wire        timeout_pulse,
    output wire        retry_pulse,
    output wire        handshake_pulse,
    input  wire [15:0] cfg_req_timeout,
    input  wire [ 3:0] cfg_req_retries,
    input  wire [ 7:0] cfg_hold_min,
    input  wire [ 7:0] cfg_blind_slots,
    input  wire [ 3:0] lock_mask
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 8;
  localparam integer RETRY_W = 4;
  localparam [7:0] STS_ALL_NOT_UPD = 8'h00;
  localparam [TIMER_W-1:0] TIMER_LAST = 1;

  // STATE
  reg [REQ_STATE_W-1:0] state_q;
  reg [COUNT_W-1:0] count_q;  // blind phase or initial hold, slots left
  reg blind_preset_q;  // blind second phase
  reg [TIMER_W-1:0] timer_q;
  reg [RETRY_W-1:0] retries_q;
  reg [1:0] type_q;
  reg [1:0] tap_q;
  reg [1:0] pidx_q;
  reg pending_q;  // software command waiting for init
  reg software_q;  // command accepted in idle
  reg [2:0] result_q;
  reg [1:0] recovery_q;
  reg init_done_q;
  reg busy_q;
  reg res_valid_q;
  reg [2:0] res_code_q;
  reg fail_q;
  reg timeout_q;
  reg retry_q;
  reg handshake_q;

  // STATUS DECODE
  // READY and the reserved bits belong to the supervisor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIELD_W-1:0] status_field = rx_sts_field;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] tap_status = status_field[7:0];
  wire [1:0] own_status = tap_status[2*tap_q+:2];
  wire is_preset = (type_q == CMD_PRESET);
  wire all_not_updated = (tap_status == STS_ALL_NOT_UPD);
  wire       all_answered = (tap_status[1:0] != STS_NOT_UPD) && (tap_status[3:2] != STS_NOT_UPD) &&
      (tap_status[5:4] != STS_NOT_UPD) && (tap_status[7:6] != STS_NOT_UPD);
  wire answered = is_preset ? all_answered : (own_status != STS_NOT_UPD);
  wire released = is_preset ? all_not_updated : (own_status == STS_NOT_UPD);

  reg [2:0] answer_code;

  always @(*) begin
    case (own_status)
      STS_MINIMUM: answer_code = RES_MINIMUM;
      STS_MAXIMUM: answer_code = RES_MAXIMUM;
      default:     answer_code = RES_UPDATED;
    endcase
    if (is_preset) begin
      answer_code = RES_UPDATED;
    end
  end

  // WAITS AND TIMER
  wire waiting = (state_q == REQ_ST_SEND) || (state_q == REQ_ST_HOLD) ||
      ((state_q == REQ_ST_INIT) && (count_q == {COUNT_W{1'b0}}));
  wire timer_expired = waiting && slot_tick && (timer_q == TIMER_LAST);
  wire retry_left = (retries_q < cfg_req_retries);

  // The end of a wait wins over its timer, so an expiry in that cycle counts
  // neither as a timeout nor as a retry.
  wire wait_ends = ((state_q == REQ_ST_INIT) && (count_q == {COUNT_W{1'b0}}) && frame_good && all_not_updated) ||
      ((state_q == REQ_ST_SEND) && frame_good && answered) ||
      ((state_q == REQ_ST_HOLD) && frame_good && released);
  wire expiry = timer_expired && !wait_ends;
  wire accept = cmd_valid && cmd_ready;
  // RECOVERY PRESET
  // The first preset at or after the recovery index that has not broken lock,
  // or the index itself when all four have.
  reg [1:0] recovery_pick;
  reg [1:0] candidate;
  integer offset;

  always @(*) begin
    recovery_pick = recovery_q;
    for (offset = 3; offset >= 0; offset = offset - 1) begin
      candidate = recovery_q + offset[1:0];
      if (!lock_mask[candidate]) begin
        recovery_pick = candidate;
      end
    end
  end

  wire control = go_idle || start_blind || start_init;

  // A zero slot count acts as one slot.
  wire [COUNT_W-1:0] blind_slots = (cfg_blind_slots == {COUNT_W{1'b0}}) ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
      cfg_blind_slots;
  // The timer ends at 1, not 0, so it loads the timeout without a subtraction.
  wire [TIMER_W-1:0] timer_load = (cfg_req_timeout == {TIMER_W{1'b0}}) ? TIMER_LAST : cfg_req_timeout;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= REQ_ST_IDLE;
      count_q        <= {COUNT_W{1'b0}};
      blind_preset_q <= 1'b0;
      retries_q      <= {RETRY_W{1'b0}};
      type_q         <= CMD_INC;
      tap_q          <= 2'd0;
      pidx_q         <= 2'd0;
      pending_q      <= 1'b0;
      software_q     <= 1'b0;
      result_q       <= RES_NONE;
      recovery_q     <= 2'd0;
      init_done_q    <= 1'b0;
      busy_q         <= 1'b0;
      res_valid_q    <= 1'b0;
      res_code_q     <= RES_NONE;
      fail_q         <= 1'b0;
      timeout_q      <= 1'b0;
      retry_q        <= 1'b0;
      handshake_q    <= 1'b0;
    end else begin
      res_valid_q <= 1'b0;
      fail_q      <= 1'b0;
      timeout_q   <= 1'b0;
      retry_q     <= 1'b0;
      handshake_q <= 1'b0;

      if (control) begin
        // An accepted or in-flight command ends failed.
        if (busy_q || accept) begin
          res_valid_q <= 1'b1;
          res_code_q  <= RES_FAILED;
        end
        busy_q     <= 1'b0;
        pending_q  <= 1'b0;
        software_q <= 1'b0;
        retries_q  <= {RETRY_W{1'b0}};
        if (go_idle) begin
          state_q        <= REQ_ST_IDLE;
          count_q        <= {COUNT_W{1'b0}};
          blind_preset_q <= 1'b0;
          // STOP keeps a finished init only when no request level was out.
          init_done_q    <= init_done_q && !busy_q;
        end else if (start_blind) begin
          state_q        <= REQ_ST_BLIND;
          count_q        <= blind_slots;
          blind_preset_q <= 1'b0;
          init_done_q    <= 1'b0;
        end else begin
          state_q        <= REQ_ST_INIT;
          count_q        <= cfg_hold_min;
          blind_preset_q <= 1'b0;
          init_done_q    <= 1'b0;
        end
      end else begin
        // RETRIES
        if (expiry) begin
          timeout_q <= 1'b1;
          if (retry_left) begin
            retry_q   <= 1'b1;
            retries_q <= retries_q + 1'b1;
          end
        end

        case (state_q)
          REQ_ST_IDLE: begin
            if (accept) begin
              busy_q     <= 1'b1;
              software_q <= 1'b1;
              type_q     <= cmd_type;
              tap_q      <= cmd_tap;
              pidx_q     <= cmd_preset;
              result_q   <= RES_NONE;
              retries_q  <= {RETRY_W{1'b0}};
              if (init_done_q) begin
                state_q <= REQ_ST_SEND;
              end else begin
                state_q   <= REQ_ST_INIT;
                count_q   <= cfg_hold_min;
                pending_q <= 1'b1;
              end
            end
          end

          REQ_ST_BLIND: begin
            if (slot_tick) begin
              if (count_q > {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
                count_q <= count_q - 1'b1;
              end else if (!blind_preset_q) begin
                blind_preset_q <= 1'b1;
                count_q        <= blind_slots;
                recovery_q     <= recovery_pick;
              end else begin
                blind_preset_q <= 1'b0;
                recovery_q     <= recovery_q + 1'b1;
                state_q        <= REQ_ST_INIT;
                count_q        <= cfg_hold_min;
              end
            end
          end

          REQ_ST_INIT: begin
            if (count_q != {COUNT_W{1'b0}}) begin
              // Status is ignored here because frames already in flight may
              // still carry replies to requests from before the restart.
              if (slot_tick) begin
                count_q <= count_q - 1'b1;
                if (count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
                  retries_q <= {RETRY_W{1'b0}};
                end
              end
            end else if (frame_good && all_not_updated) begin
              init_done_q <= 1'b1;
              retries_q   <= {RETRY_W{1'b0}};
              if (pending_q) begin
                pending_q <= 1'b0;
                state_q   <= REQ_ST_SEND;
              end else begin
                state_q <= REQ_ST_READY;
              end
            end else if (timer_expired && !retry_left) begin
              fail_q     <= 1'b1;
              state_q    <= REQ_ST_IDLE;
              pending_q  <= 1'b0;
              software_q <= 1'b0;
              if (busy_q) begin
                busy_q      <= 1'b0;
                res_valid_q <= 1'b1;
                res_code_q  <= RES_FAILED;
              end
            end
          end

          REQ_ST_READY: begin
            if (accept) begin
              busy_q     <= 1'b1;
              software_q <= 1'b0;
              type_q     <= cmd_type;
              tap_q      <= cmd_tap;
              pidx_q     <= cmd_preset;
              result_q   <= RES_NONE;
              retries_q  <= {RETRY_W{1'b0}};
              state_q    <= REQ_ST_SEND;
            end
          end

          REQ_ST_SEND: begin
            if (frame_good && answered) begin
              result_q  <= answer_code;
              retries_q <= {RETRY_W{1'b0}};
              state_q   <= REQ_ST_HOLD;
            end else if (timer_expired && !retry_left) begin
              fail_q      <= 1'b1;
              init_done_q <= 1'b0;
              state_q     <= REQ_ST_IDLE;
              busy_q      <= 1'b0;
              software_q  <= 1'b0;
              res_valid_q <= 1'b1;
              res_code_q  <= RES_FAILED;
            end
          end

          REQ_ST_HOLD: begin
            if (frame_good && released) begin
              busy_q      <= 1'b0;
              res_valid_q <= 1'b1;
              res_code_q  <= result_q;
              handshake_q <= 1'b1;
              software_q  <= 1'b0;
              state_q     <= software_q ? REQ_ST_IDLE : REQ_ST_READY;
            end else if (timer_expired && !retry_left) begin
              fail_q      <= 1'b1;
              init_done_q <= 1'b0;
              state_q     <= REQ_ST_IDLE;
              busy_q      <= 1'b0;
              software_q  <= 1'b0;
              res_valid_q <= 1'b1;
              res_code_q  <= RES_FAILED;
            end
          end

          default: begin
            state_q <= REQ_ST_IDLE;
          end
        endcase
      end
    end
  end

  // TIMER
  // Every wait starts from the same count, so the reloads are gathered here to
  // keep the status decode off the long path through the state machine.
  wire timer_reload = control || accept || (expiry && retry_left) ||
      ((state_q == REQ_ST_INIT) && (count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && slot_tick) || wait_ends;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= TIMER_LAST;
    end else if (timer_reload) begin
      timer_q <= timer_load;
    end else if (waiting && slot_tick && !timer_expired) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  // REQUEST FIELD
  reg [FIELD_W-1:0] request;

  always @(*) begin
    request = {FIELD_W{1'b0}};
    if (state_q == REQ_ST_SEND) begin
      if (is_preset) begin
        request[REQ_PRESET_BIT]  = 1'b1;
        request[REQ_PIDX_LSB+:2] = pidx_q;
      end else begin
        request[2*tap_q+:2] = (type_q == CMD_DEC) ? REQ_DEC : REQ_INC;
      end
    end else if ((state_q == REQ_ST_BLIND) && blind_preset_q) begin
      request[REQ_PRESET_BIT]  = 1'b1;
      request[REQ_PIDX_LSB+:2] = recovery_q;
    end
  end

  // OUTPUTS
  assign cmd_ready       = ((state_q == REQ_ST_IDLE) || (state_q == REQ_ST_READY)) && !busy_q;
  assign res_valid       = res_valid_q;
  assign res_code        = res_code_q;
  assign tx_req_field    = request;
  assign state           = state_q;
  assign init_done       = init_done_q;
  assign busy            = busy_q;
  assign fail            = fail_q;
  assign timeout_pulse   = timeout_q;
  assign retry_pulse     = retry_q;
  assign handshake_pulse = handshake_q;

endmodule
