// Interrupts, event counters, result capture and the software request path.
module blt_regs_status #(
    parameter BG_MONITOR = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    // accepted write
    input  wire         write_ok,
    input  wire [  9:0] word,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 31:0] pwdata,               // bits [15:8] unused
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         irq,
    // status registers
    output wire [  7:0] irq_status,
    output wire [  7:0] irq_enable,
    output wire [  5:0] sw_request,
    output wire         sw_busy,
    output wire [  2:0] sw_result,
    output wire         sw_go_ok,
    output wire         eye_start_ok,
    output wire [127:0] cnt_value,
    output wire [ 31:0] rx_fields,
    output wire [  6:0] bg_threshold,
    output wire [ 15:0] bg_interval,
    output wire [ 31:0] bg_height,
    // software request path
    output wire         sw_cmd_valid,
    output wire [  1:0] sw_cmd_type,
    output wire [  1:0] sw_cmd_tap,
    output wire [  1:0] sw_cmd_preset,
    input  wire         sw_cmd_ready,
    input  wire         sw_res_valid,
    input  wire [  2:0] sw_res_code,
    output wire         eye_start,
    // supervisor
    input  wire [  2:0] sup_state,
    input  wire         sup_train_start,
    input  wire         sup_go_idle,
    input  wire         sup_mission_entered,
    input  wire         sup_failed_entered,
    input  wire         sup_restart_pulse,
    input  wire         rsp_fallback,
    // deframer
    input  wire         dfr_frame_good,
    input  wire [ 15:0] dfr_rx_req_field,
    input  wire [ 15:0] dfr_rx_sts_field,
    input  wire         dfr_crc_error,
    input  wire         dfr_lock_loss,
    // request engine
    input  wire         req_timeout_pulse,
    input  wire         req_retry_pulse,
    input  wire         req_handshake_pulse,
    // eye monitor
    input  wire         eye_busy,
    input  wire         eye_win_done,
    input  wire         eye_bg_win_done,
    input  wire [ 23:0] eye_heights,
    input  wire [  7:0] eye_min_height,
    // hill climber
    input  wire         hcl_done
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_fields.vh"
  `include "blt_states.vh"
  `include "blt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNTERS = 8;
  localparam integer CNT_W = 16;
  localparam integer WORD_ADDR_W = APB_ADDR_W - 2;

  // WORD ADDRESSES
  localparam [WORD_ADDR_W-1:0] A_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam [WORD_ADDR_W-1:0] A_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam [WORD_ADDR_W-1:0] A_SW_REQ = REG_SW_REQ[11:2];
  localparam [WORD_ADDR_W-1:0] A_EYE_CMD = REG_EYE_CMD[11:2];
  localparam [WORD_ADDR_W-1:0] A_BG_CFG = REG_BG_CFG[11:2];
  localparam [WORD_ADDR_W-1:0] A_CNT_HSHAKE = REG_CNT_HSHAKE[11:2];

  // BACKGROUND MONITOR REGISTERS
  wire low_eye;

  generate
    if (BG_MONITOR != 0) begin : g_bg_regs
      reg [ 6:0] bg_threshold_q;
      reg [15:0] bg_interval_q;
      reg [31:0] bg_height_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bg_threshold_q <= 7'd8;
          bg_interval_q  <= 16'd1024;
          bg_height_q    <= 32'd0;
        end else begin
          if (write_ok && (word == A_BG_CFG)) begin
            bg_threshold_q <= pwdata[6:0];
            bg_interval_q  <= pwdata[31:16];
          end
          if (eye_bg_win_done) begin
            bg_height_q <= {eye_min_height, eye_heights};
          end
        end
      end

      assign bg_threshold = bg_threshold_q;
      assign bg_interval  = bg_interval_q;
      assign bg_height    = bg_height_q;
      assign low_eye      = eye_bg_win_done & (eye_min_height < {1'b0, bg_threshold_q});
    end else begin : g_no_bg_regs
      // The background window result has no reader in this build.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [32:0] bg_data_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign bg_data_unused = {eye_bg_win_done, eye_min_height, eye_heights};
      assign bg_threshold   = 7'd0;
      assign bg_interval    = 16'd0;
      assign bg_height      = 32'd0;
      assign low_eye        = 1'b0;
    end
  endgenerate

  // SOFTWARE REQUEST
  // The command is copied at GO, so a later write of the fields never
  // changes a request the engine has not yet taken.
  reg  [1:0] sw_tap_q;
  reg  [1:0] sw_command_q;
  reg  [1:0] sw_index_q;
  reg  [1:0] issued_tap_q;
  reg  [1:0] issued_command_q;
  reg  [1:0] issued_index_q;
  reg        sw_busy_q;
  reg        sw_pending_q;
  reg  [2:0] sw_result_q;
  reg        sw_done;
  wire       sw_go;
  wire       sw_accept;
  wire       sw_abort;
  wire       wr_sw_req;

  assign wr_sw_req = write_ok & (word == A_SW_REQ);
  assign sw_go     = pwdata[31];
  assign sw_go_ok  = (sup_state == SUP_IDLE) & ~sw_busy_q & (pwdata[3:2] != 2'd0);
  assign sw_accept = wr_sw_req & sw_go;
  assign sw_abort  = sw_busy_q & (sup_train_start | sup_go_idle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_tap_q         <= 2'd0;
      sw_command_q     <= 2'd0;
      sw_index_q       <= 2'd0;
      issued_tap_q     <= 2'd0;
      issued_command_q <= 2'd0;
      issued_index_q   <= 2'd0;
      sw_busy_q        <= 1'b0;
      sw_pending_q     <= 1'b0;
      sw_result_q      <= RES_NONE;
      sw_done          <= 1'b0;
    end else begin
      if (wr_sw_req) begin
        sw_tap_q     <= pwdata[1:0];
        sw_command_q <= pwdata[3:2];
        sw_index_q   <= pwdata[5:4];
      end

      sw_done <= 1'b0;
      if (sw_accept) begin
        issued_tap_q     <= pwdata[1:0];
        issued_command_q <= pwdata[3:2];
        issued_index_q   <= pwdata[5:4];
        sw_busy_q        <= 1'b1;
        sw_pending_q     <= 1'b1;
        sw_result_q      <= RES_NONE;
      end else if (sw_abort) begin
        sw_busy_q    <= 1'b0;
        sw_pending_q <= 1'b0;
        sw_result_q  <= RES_FAILED;
        sw_done      <= 1'b1;
      end else if (sw_pending_q) begin
        if (sw_cmd_ready) begin
          sw_pending_q <= 1'b0;
        end
      end else if (sw_busy_q && sw_res_valid) begin
        sw_busy_q   <= 1'b0;
        sw_result_q <= sw_res_code;
        sw_done     <= 1'b1;
      end
    end
  end

  assign sw_cmd_valid  = sw_pending_q;
  assign sw_cmd_type   = issued_command_q;
  assign sw_cmd_tap    = issued_tap_q;
  assign sw_cmd_preset = issued_index_q;

  // EYE COMMAND
  // The monitor raises busy after it takes the start, so a start issued in
  // the last two cycles also counts as busy.
  reg eye_start_q;
  reg eye_start_d1_q;

  assign eye_start_ok = (sup_state == SUP_IDLE) & ~eye_busy & ~eye_start_q & ~eye_start_d1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_start_q    <= 1'b0;
      eye_start_d1_q <= 1'b0;
    end else begin
      eye_start_q    <= write_ok & (word == A_EYE_CMD) & pwdata[0];
      eye_start_d1_q <= eye_start_q;
    end
  end

  assign eye_start = eye_start_q;

  // INTERRUPTS
  reg  [IRQ_W-1:0] irq_status_q;
  reg  [IRQ_W-1:0] irq_enable_q;
  reg              irq_q;
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear;

  assign irq_set[IRQ_MISSION] = sup_mission_entered;
  assign irq_set[IRQ_FAILED] = sup_failed_entered;
  assign irq_set[IRQ_RESTART] = sup_restart_pulse;
  assign irq_set[IRQ_LOCK_LOSS] = dfr_lock_loss;
  assign irq_set[IRQ_SW_DONE] = sw_done;
  assign irq_set[IRQ_EYE_DONE] = eye_win_done;
  assign irq_set[IRQ_LOW_EYE] = low_eye;
  assign irq_set[IRQ_CLIMB_DONE] = hcl_done;
  assign irq_clear = (write_ok && (word == A_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      if (write_ok && (word == A_IRQ_ENABLE)) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // EVENT COUNTERS
  // A clear and an increment in one cycle leave 1.
  wire [COUNTERS-1:0] cnt_inc;

  assign cnt_inc = {
    rsp_fallback,
    sup_restart_pulse,
    req_retry_pulse,
    req_timeout_pulse,
    dfr_lock_loss,
    dfr_crc_error,
    eye_win_done,
    req_handshake_pulse
  };

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg  [CNT_W-1:0] count_q;
      wire             clear;

      assign clear = write_ok & (word == A_CNT_HSHAKE + counter);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CNT_W{1'b0}};
        end else if (clear) begin
          count_q <= {{(CNT_W - 1) {1'b0}}, cnt_inc[counter]};
        end else if (cnt_inc[counter] && !(&count_q)) begin
          count_q <= count_q + 1'b1;
        end
      end

      assign cnt_value[counter*CNT_W+:CNT_W] = count_q;
    end
  endgenerate

  // RECEIVED FIELDS
  reg [31:0] rx_fields_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fields_q <= 32'd0;
    end else if (dfr_frame_good) begin
      rx_fields_q <= {dfr_rx_sts_field, dfr_rx_req_field};
    end
  end

  // STATUS OUTPUTS
  assign irq = irq_q;
  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;
  assign sw_request = {sw_index_q, sw_command_q, sw_tap_q};
  assign sw_busy = sw_busy_q;
  assign sw_result = sw_result_q;
  assign rx_fields = rx_fields_q;

endmodule
