module blt_top_checker (
  input wire         rx_clk,
  input wire         rx_rst_n,
  input wire         tx_clk,
  input wire         tx_rst_n,
  input wire         test_en,
  input wire [223:0] afe_dec,
  input wire [111:0] afe_err,
  input wire         afe_cdr_lock,
  input wire         pcs_link_fault,
  input wire [6:0]   afe_dac_code,
  input wire         psel,
  input wire         penable,
  input wire         pwrite,
  input wire [11:0]  paddr,
  input wire [31:0]  pwdata,
  input wire [31:0]  prdata,
  input wire         pready,
  input wire         pslverr,
  input wire         irq,
  input wire         rx_mission,
  input wire [223:0] pcs_tx_sym,
  input wire [223:0] ser_tx_sym,
  input wire [6:0]   drv_cm2,
  input wire [6:0]   drv_cm1,
  input wire [6:0]   drv_c0,
  input wire [6:0]   drv_cp1,
  input wire         drv_load,
  input wire         tx_mission
);

  `include "blt_frame.vh"
  `include "blt_fields.vh"
  `include "blt_regs.vh"

  // LIMITS IN FORCE (shadow of the APB writes)

  logic signed [6:0] limit_min [0:3];
  logic signed [6:0] limit_max [0:3];
  logic [8:0]        sum_max;

  wire apb_write = psel && penable && pwrite && pready && !pslverr;

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      limit_min[0] <= CM2_MIN_INIT;
      limit_max[0] <= CM2_MAX_INIT;
      limit_min[1] <= CM1_MIN_INIT;
      limit_max[1] <= CM1_MAX_INIT;
      limit_min[2] <= C0_MIN_INIT;
      limit_max[2] <= C0_MAX_INIT;
      limit_min[3] <= CP1_MIN_INIT;
      limit_max[3] <= CP1_MAX_INIT;
      sum_max      <= SUM_MAX_INIT;
    end else if (apb_write) begin
      for (int t = 0; t < 4; t++) begin
        if ({paddr[11:2], 2'b00} == REG_TAP_LIMIT0 + 12'(4 * t)) begin
          limit_min[t] <= pwdata[6:0];
          limit_max[t] <= pwdata[14:8];
        end
      end
      if ({paddr[11:2], 2'b00} == REG_SUM_LIMIT) sum_max <= pwdata[8:0];
    end
  end

  // LIMITS OF THE LAST RECEIVE CYCLES
  // The responder takes the limits no earlier than cycle 0 of the reply
  // latency table. Its status is on our port by the end of cycle 36 (word 11
  // of the second frame, which starts by cycle 25), and its set is on the
  // driver by the end of cycle 17 (captured by 14, loaded three cycles later).
  // A status or a load is judged against the limits of every receive cycle in
  // that span, plus one for the phase between the clocks.
  localparam int STATUS_SPAN = 38;
  localparam int LOAD_SPAN   = 19;

  logic signed [6:0] past_min [0:STATUS_SPAN-1][0:3];    // entry k: k + 1 receive cycles ago
  logic signed [6:0] past_max [0:STATUS_SPAN-1][0:3];
  logic [8:0]        past_sum [0:STATUS_SPAN-1];
  logic [5:0]        past_count = '0;                    // entries written

  always @(posedge rx_clk) begin
    past_min[0] <= limit_min;
    past_max[0] <= limit_max;
    past_sum[0] <= sum_max;
    for (int k = 1; k < STATUS_SPAN; k++) begin
      past_min[k] <= past_min[k-1];
      past_max[k] <= past_max[k-1];
      past_sum[k] <= past_sum[k-1];
    end
    if (past_count < 6'(STATUS_SPAN)) past_count <= past_count + 6'd1;
  end

  // DRIVER BUS

  wire signed [6:0] drv [0:3];
  assign drv[0] = drv_cm2;
  assign drv[1] = drv_cm1;
  assign drv[2] = drv_c0;
  assign drv[3] = drv_cp1;

  wire [27:0] drv_bus = {drv_cp1, drv_c0, drv_cm1, drv_cm2};
  wire [27:0] drv_reset_bus = PRESET0_INIT;

  function automatic int magnitude(logic signed [6:0] value);
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  wire [9:0] drv_sum = 10'(magnitude(drv[0]) + magnitude(drv[1]) + magnitude(drv[2]) + magnitude(drv[3]));

  logic signed [6:0] drv_last [0:3];

  always @(posedge tx_clk)
    for (int t = 0; t < 4; t++) drv_last[t] <= drv[t];

  wire [27:0] drv_last_bus = {drv_last[3], drv_last[2], drv_last[1], drv_last[0]};
  wire [9:0]  drv_last_sum = 10'(magnitude(drv_last[0]) + magnitude(drv_last[1]) + magnitude(drv_last[2])
                               + magnitude(drv_last[3]));

  // After a transmit reset the set in use is sent again, and it was judged
  // when it was first loaded.
  logic [27:0] loaded_bus;
  logic        loaded_once = 1'b0;

  always @(posedge tx_clk)
    if (tx_rst_n && drv_load) begin
      loaded_bus  <= drv_bus;
      loaded_once <= 1'b1;
    end

  // A new value may lie outside the limits only when a limit was written
  // below the coefficient and the step moved it back towards the range.
  function automatic bit tap_in_limits(logic signed [6:0] value, logic signed [6:0] last,
                                       logic signed [6:0] low, logic signed [6:0] high);
    if (value >= low && value <= high) return 1;
    if (value == last) return 1;
    if (value > high) return (last > value);
    return (last < value);
  endfunction

  function automatic bit set_in_limits(logic [27:0] set, logic [27:0] last, logic [9:0] sum, logic [9:0] last_sum,
                                       logic signed [6:0] low [0:3], logic signed [6:0] high [0:3],
                                       logic [8:0] sum_limit);
    for (int t = 0; t < 4; t++)
      if (!tap_in_limits(set[7*t +: 7], last[7*t +: 7], low[t], high[t])) return 0;
    return sum <= 10'(sum_limit) || sum <= last_sum;
  endfunction

  logic load_in_limits;

  always_comb begin
    load_in_limits = (loaded_once && drv_bus == loaded_bus)
                  || set_in_limits(drv_bus, drv_last_bus, drv_sum, drv_last_sum, limit_min, limit_max, sum_max);
    for (int k = 0; k < LOAD_SPAN - 1; k++)
      if (k < int'(past_count)
          && set_in_limits(drv_bus, drv_last_bus, drv_sum, drv_last_sum, past_min[k], past_max[k], past_sum[k]))
        load_in_limits = 1;
  end

  wire drv_changed = (drv[0] != drv_last[0]) || (drv[1] != drv_last[1])
                  || (drv[2] != drv_last[2]) || (drv[3] != drv_last[3]);

  // TRANSMITTED FRAMES

  logic [31:0] word_marker;
  logic        word_pam2_head;
  logic        word_pam2_tail;
  logic [15:0] word_req;
  logic [15:0] word_sts;
  logic [15:0] word_crc;

  always_comb begin
    word_pam2_head = 1'b1;
    word_pam2_tail = 1'b1;
    for (int s = 0; s < MARKER_LEN; s++) begin
      word_marker[31-s] = ser_tx_sym[2*s+1];
      if (ser_tx_sym[2*s]) word_pam2_head = 1'b0;
    end
    for (int i = 0; i < 16; i++) begin
      word_req[15-i] = ser_tx_sym[2*(TRAILER_LANE + i) + 1];
      word_sts[15-i] = ser_tx_sym[2*(TRAILER_LANE + 16 + i) + 1];
      word_crc[15-i] = ser_tx_sym[2*(TRAILER_LANE + 32 + i) + 1];
    end
    for (int l = TRAILER_LANE; l < LANES; l++)
      if (ser_tx_sym[2*l]) word_pam2_tail = 1'b0;
  end

  function automatic logic [15:0] crc16(input logic [31:0] data);
    logic [15:0] crc;
    crc = CRC_SEED;
    for (int i = 31; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  wire marker_word = (word_marker == MARKER) && word_pam2_head;

  logic [3:0]  frame_word;                    // index of the last word, when in_frame
  logic        in_frame;
  logic [15:0] last_req;
  logic [15:0] last_sts = '0;                 // kept through a transmit reset

  // the word now on the port
  wire [3:0] word_index = (in_frame && frame_word != 4'(TRAILER_WORD)) ? frame_word + 4'd1 : 4'd0;
  wire       frame_now = (in_frame && frame_word != 4'(TRAILER_WORD)) || marker_word;
  wire       trailer_word = frame_now && word_index == 4'(TRAILER_WORD);

  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      in_frame   <= 1'b0;
      frame_word <= '0;
      last_req   <= '0;
    end else begin
      if (in_frame && frame_word != 4'(TRAILER_WORD)) begin
        frame_word <= frame_word + 4'd1;
      end else if (marker_word) begin
        in_frame   <= 1'b1;
        frame_word <= '0;
      end else begin
        in_frame   <= 1'b0;
      end
      if (trailer_word) last_req <= word_req;
    end
  end

  // A status that stands through a transmit reset is not new after it.
  always @(posedge tx_clk) if (tx_rst_n && trailer_word) last_sts <= word_sts;

  // REQUEST FIELD RULES

  function automatic int requests_in(logic [15:0] req);
    int count;
    count = req[REQ_PRESET_BIT] ? 1 : 0;
    for (int t = 0; t < 4; t++) if (req[2*t +: 2] != REQ_HOLD) count++;
    return count;
  endfunction

  function automatic bit codes_legal(logic [15:0] req);
    for (int t = 0; t < 4; t++) if (req[2*t +: 2] == REQ_RSVD) return 0;
    return req[15:11] == 5'b0 && (req[REQ_PRESET_BIT] || req[10:9] == 2'b00);
  endfunction

  // A direct change between increment and decrement is never an edge at the
  // partner, so the request would be lost.
  function automatic bit reverses(logic [15:0] previous, logic [15:0] current);
    for (int t = 0; t < 4; t++)
      if (previous[2*t +: 2] != REQ_HOLD && current[2*t +: 2] != REQ_HOLD
          && previous[2*t +: 2] != current[2*t +: 2]) return 1;
    return 0;
  endfunction

  // STATUS RULES

  // The framer samples the bundle's fields at word 8, and the driver loads a
  // bundle three cycles after its capture, so the set sent with a trailer's
  // status is the one on the driver in the cycle before the trailer word. A
  // status stays while the request level repeats and other taps may step
  // meanwhile, so only a new maximum or minimum is judged. A refusal by the sum
  // limit is taken against the running sum in tap order, so each other tap
  // reported updated may have lowered the sum by one after it.
  function automatic bit status_at_limit(int t, logic [15:0] statuses, logic [27:0] set, logic [9:0] sum,
                                         logic signed [6:0] low, logic signed [6:0] high, logic [8:0] sum_limit);
    logic signed [6:0] value;
    int                slack;
    value = set[7*t +: 7];
    slack = 0;
    for (int u = 0; u < 4; u++) if (u != t && statuses[2*u +: 2] == STS_UPDATED) slack++;
    if (statuses[2*t +: 2] == STS_MAXIMUM)
      return value >= high || (value >= 0 && int'(sum) + slack >= int'(sum_limit));
    if (statuses[2*t +: 2] == STS_MINIMUM)
      return value <= low || (value <= 0 && int'(sum) + slack >= int'(sum_limit));
    return 1;
  endfunction

  logic [3:0] limit_status;                   // new maximum or minimum in the trailer
  logic [3:0] limit_ok;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      limit_status[t] = word_sts[2*t+1] && word_sts[2*t +: 2] != last_sts[2*t +: 2];
      limit_ok[t] = status_at_limit(t, word_sts, drv_last_bus, drv_last_sum, limit_min[t], limit_max[t], sum_max);
      for (int k = 0; k < STATUS_SPAN - 1; k++)
        if (k < int'(past_count) && status_at_limit(t, word_sts, drv_last_bus, drv_last_sum,
                                              past_min[k][t], past_max[k][t], past_sum[k]))
          limit_ok[t] = 1;
    end
  end

  // ASSERTIONS

  int failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%s failed (driver %h, last %h, load %b)", name, drv_bus,
           {drv_last[3], drv_last[2], drv_last[1], drv_last[0]}, drv_load);
  endfunction

  // Reset checks skip the first edge of each clock. A simulation that starts
  // from random register values may see no reset edge before it.
  logic rx_started = 1'b0;
  logic tx_started = 1'b0;
  always @(posedge rx_clk) rx_started <= 1'b1;
  always @(posedge tx_clk) tx_started <= 1'b1;

  // reset behaviour at the ports
  a_pready_in_reset: assert property (@(posedge rx_clk)
      (rx_started && !rx_rst_n) |-> !pready)
    else fail("a_pready_in_reset");
  a_ser_in_reset: assert property (@(posedge tx_clk)
      (tx_started && !tx_rst_n) |-> ser_tx_sym == '0)
    else fail("a_ser_in_reset");
  a_drv_in_reset: assert property (@(posedge tx_clk)
      (tx_started && !tx_rst_n) |-> drv_bus == drv_reset_bus && !drv_load)
    else fail("a_drv_in_reset");

  // driver bus
  a_drv_stable: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      !drv_load |-> !drv_changed)
    else fail("a_drv_stable");
  a_drv_load_change: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      drv_load |-> drv_changed)
    else fail("a_drv_load_change");
  a_drv_load_pulse: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      drv_load |=> !drv_load)
    else fail("a_drv_load_pulse");
  a_drv_limits: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      drv_load |-> load_in_limits)
    else fail("a_drv_limits");

  // transmitted frames
  a_trailer_pam2: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> word_pam2_tail)
    else fail("a_trailer_pam2");
  a_trailer_crc: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> word_crc == crc16({word_req, word_sts}))
    else fail("a_trailer_crc");
  a_frame_whole: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      (in_frame && frame_word != 4'(TRAILER_WORD)) |-> !marker_word)
    else fail("a_frame_whole");
  a_frame_training: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      (frame_now && word_index >= 4'd1 && word_index <= 4'd10) |-> !tx_mission)
    else fail("a_frame_training");
  a_req_one: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> requests_in(word_req) <= 1)
    else fail("a_req_one");
  a_req_codes: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> codes_legal(word_req))
    else fail("a_req_codes");
  a_req_no_reversal: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> !reverses(last_req, word_req))
    else fail("a_req_no_reversal");
  a_sts_reserved: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> word_sts[15:9] == 7'b0)
    else fail("a_sts_reserved");
  a_sts_at_limit: assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      trailer_word |-> (limit_status & ~limit_ok) == 4'b0)
    else fail("a_sts_at_limit");

endmodule
