`timescale 1ps / 1fs

module blt_partner #(
  parameter int LOCK_GOOD = 2,
  parameter int LOSS_BAD  = 3
) (
  input  wire          tx_clk,
  input  wire          tx_rst_n,
  output logic [223:0] tx_sym,
  input  wire          rx_clk,
  input  wire          rx_rst_n,
  input  wire  [223:0] rx_sym,
  output logic [27:0]  coef
);

  `include "blt_frame.vh"
  `include "blt_fields.vh"
  `include "blt_states.vh"

  localparam int PM_TRAIN   = 0;
  localparam int PM_SILENT  = 1;
  localparam int PM_MISSION = 2;

  localparam int RX_SEARCH = 0;
  localparam int RX_CAND   = 1;
  localparam int RX_LOCK   = 2;

  // CRC AND PRBS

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

  logic [30:0] prbs_window;

  function automatic logic prbs_next();
    logic bit_out;
    bit_out = prbs_window[0];
    prbs_window = {prbs_window[0] ^ prbs_window[3], prbs_window[30:1]};
    return bit_out;
  endfunction

  // TRANSMITTER STATE

  int          offset = 0;                  // lane of frame symbol 0
  int          extra_words = 0;             // one-shot frame delay in words
  int          tx_mode_req = PM_TRAIN;
  int          tx_mode = PM_TRAIN;
  int          tx_pos = -1;                 // next frame symbol, -1 between frames
  int          tx_gap = 0;
  bit          tx_prbs_restart = 1;
  logic [1:0]  tx_frame [0:FRAME_SYMS-1];
  logic [1:0]  pcs_count = 0;

  logic [15:0] tx_req = 16'h0000;           // request field sent
  bit          ready = 0;
  logic [15:0] tx_last_req = 16'h0000;      // request field of the last trailer built
  logic [15:0] tx_prev_level = 16'h0000;    // last non-hold request value
  int          tx_same_frames = 0;          // trailers built with the present request value

  int unsigned tx_frames = 0;               // trailers built
  realtime     tx_trailer_time = 0;         // emission of the last trailer word
  logic [15:0] tx_trailer_req = 16'h0000;
  bit          tx_trailer_bad = 0;
  event        tx_trailer_ev;
  event        tx_frame_done_ev;

  // corruption controls
  int unsigned corrupt_next = 0;            // corrupt the next n frames
  bit          corrupt_all = 0;
  logic [31:0] corrupt_req_mask = 0;        // frame i carrying a new non-hold request
  logic [31:0] corrupt_hold_mask = 0;       // frame i carrying hold after a request
  bit          corrupt_frame [int unsigned]; // by frame number (value of tx_frames)
  int unsigned tx_corrupted = 0;
  bit          corrupt_marker = 0;          // frames begun while set carry a damaged marker

  // RECEIVER STATE

  int          rx_state = RX_SEARCH;
  int          rx_pos = 0;
  logic [31:0] rx_shift = 0;
  logic [1:0]  rx_frame [0:FRAME_SYMS-1];
  int          rx_good_run = 0;
  int          rx_bad_run = 0;
  int          rx_start_lane = 0;
  realtime     rx_word_time = 0;
  realtime     rx_prev_word_time = 0;
  realtime     rx_frame_start = 0;          // sampling edge of the word holding symbol 0
  realtime     rx_good_start = 0;
  int unsigned rx_drop_next = 0;            // treat the next n frames as bad
  logic [31:0] rx_drop_req_mask = 0;        // received frame i carrying a new non-hold request
  logic [31:0] rx_drop_hold_mask = 0;       // received frame i carrying hold after a request
  logic [15:0] rx_seen_req = 0;             // request field of the last frame with a marker
  logic [15:0] rx_prev_level = 0;
  int          rx_same_frames = 0;
  int unsigned rx_dropped = 0;

  logic [15:0] rx_req = 16'h0000;           // fields of the last good frame in lock
  logic [15:0] rx_sts = 16'h0000;
  int unsigned rx_good_count = 0;
  int unsigned rx_bad_count = 0;
  int unsigned rx_crc_errors = 0;
  int unsigned rx_lock_count = 0;
  int unsigned rx_loss_count = 0;
  event        rx_good_ev;
  bit          rx_locked = 0;

  // good-frame log for latency checks
  realtime     log_start [$];
  logic [15:0] log_sts [$];
  logic [15:0] log_req [$];
  bit          log_enable = 0;

  // RESPONDER STATE

  logic signed [6:0] pc [0:3];
  bit                pc_valid = 0;
  logic [1:0]        p_sts [0:3];
  logic [15:0]       resp_last_req = 16'h0000;
  bit                resp_last_known = 0;
  logic signed [6:0] lim_min [0:3];
  logic signed [6:0] lim_max [0:3];
  int                sum_max = 48;
  logic signed [6:0] preset_tab [0:3][0:3];
  logic [1:0]        force_answer [0:3];   // 00 none, else refuse every edge with this status
  bit                resp_frozen = 0;
  int unsigned       resp_applied = 0;     // steps and presets applied
  int unsigned       resp_edges = 0;
  realtime           resp_time = 0;
  event              resp_ev;
  bit                retrain_on_frames = 1;

  // fallback to the recovery preset, off with fallback_slots 0
  int                fallback_slots = 1024;
  logic signed [6:0] recovery_preset [0:3];
  int                fallback_count = 0;      // slots in training since the last good frame
  int unsigned       fallbacks = 0;
  bit                fallen = 0;              // one fallback until the count is cleared
  bit                fallback_refusing = 0;   // tap steps refused from a fallback until a preset
  bit                good_in_slot = 0;
  int                slot_phase = 0;
  realtime           fallback_time = 0;
  event              fallback_ev;
  int                mission_frames = 0;   // good frames received while in mission
  int                restarts = 0;

  // CAUSALITY OF THE OTHER SIDE'S HANDSHAKES
  // The other side may drop a request level only after it can have seen our
  // reply, that is after a trailer built since we first received the level
  // has left our transmitter. An aborted request is exempted by the test.
  bit          check_causality = 0;
  bit          verbose = 0;
  int          causality_errors = 0;
  int          causality_exempt = 0;
  logic [15:0] cause_level = 16'h0000;
  realtime     cause_time = 0;
  bit          cause_answered = 0;
  realtime     cause_answer_time = 0;       // end of the first frame carrying our reply
  int          cause_trailers = 0;
  realtime     tx_trailer_built = 0;
  realtime     word_period = 2108.0;
  int          other_capture = CAPTURE_WORD - 1;   // words from our sampling of word 0 to the other side's capture
  int          reply_margin = 4;                   // least cycles from our reply to the other side's capture

  // reply delay: the status sent lags the responder by this many trailers
  int          sts_delay = 0;
  logic [15:0] sts_history [$];

  // REQUEST GENERATOR SETTINGS

  int hold_min_frames = 8;
  int req_timeout = 32;
  int req_retries = 3;
  int wait_frames = 16;
  int timeouts = 0;
  int retries_done = 0;
  int handshakes = 0;

  // The partner starts from the reset values of the limit and preset
  // registers, which are the specification's tables.
  function automatic void load_defaults();
    logic [COEF_BUS_W-1:0] presets [0:3];
    presets[0] = PRESET0_INIT;
    presets[1] = PRESET1_INIT;
    presets[2] = PRESET2_INIT;
    presets[3] = PRESET3_INIT;
    lim_min[0] = CM2_MIN_INIT;
    lim_max[0] = CM2_MAX_INIT;
    lim_min[1] = CM1_MIN_INIT;
    lim_max[1] = CM1_MAX_INIT;
    lim_min[2] = C0_MIN_INIT;
    lim_max[2] = C0_MAX_INIT;
    lim_min[3] = CP1_MIN_INIT;
    lim_max[3] = CP1_MAX_INIT;
    sum_max = SUM_MAX_INIT;
    for (int p = 0; p < 4; p++)
      for (int t = 0; t < 4; t++) preset_tab[p][t] = presets[p][COEF_W*t +: COEF_W];
    for (int t = 0; t < 4; t++) begin
      pc[t] = preset_tab[0][t];
      p_sts[t] = STS_NOT_UPD;
      force_answer[t] = 2'b00;
    end
  endfunction

  initial begin
    string text;
    int    values [4];
    load_defaults();
    recovery_preset[0] = 7'sd2;
    recovery_preset[1] = -7'sd12;
    recovery_preset[2] = 7'sd30;
    recovery_preset[3] = -7'sd4;
    void'($value$plusargs("PARTNER_FALLBACK_SLOTS=%d", fallback_slots));
    if ($value$plusargs("PARTNER_RECOVERY_PRESET=%s", text)) begin
      if ($sscanf(text, "%d,%d,%d,%d", values[0], values[1], values[2], values[3]) != 4)
        $fatal(1, "blt_partner: bad +PARTNER_RECOVERY_PRESET=%s", text);
      for (int t = 0; t < 4; t++) recovery_preset[t] = 7'(values[t]);
    end
  end

  assign coef = {pc[3], pc[2], pc[1], pc[0]};

  // TRANSMITTER

  function automatic void begin_frame();
    if (tx_prbs_restart) begin
      prbs_window = '1;
      tx_prbs_restart = 0;
    end
    for (int s = 0; s < FRAME_SYMS; s++) begin
      logic msb;
      logic lsb;
      msb = prbs_next();
      lsb = prbs_next();
      tx_frame[s] = {msb, lsb};
    end
    for (int s = 0; s < MARKER_LEN; s++) tx_frame[s] = {MARKER[31-s] ^ (corrupt_marker && s % 4 == 0), 1'b0};
  endfunction

  function automatic void build_trailer();
    logic [15:0] req;
    logic [15:0] sts;
    logic [15:0] crc;
    bit          bad;
    req = tx_req;
    sts = {7'b0, ready, p_sts[3], p_sts[2], p_sts[1], p_sts[0]};
    sts_history.push_back(sts);
    while (sts_history.size() > sts_delay + 1) void'(sts_history.pop_front());
    sts = {7'b0, ready, sts_history[0][7:0]};
    tx_trailer_built = $realtime;
    crc = crc16({req, sts});

    if (req != tx_last_req) tx_same_frames = 0;
    else tx_same_frames++;
    if (req != 16'h0000) tx_prev_level = req;

    bad = corrupt_all || corrupt_frame.exists(tx_frames);
    if (corrupt_next > 0) begin
      bad = 1;
      corrupt_next--;
    end
    if (tx_same_frames < 32) begin
      if (req != 16'h0000 && corrupt_req_mask[tx_same_frames]) bad = 1;
      if (req == 16'h0000 && tx_prev_level != 16'h0000 && corrupt_hold_mask[tx_same_frames]) bad = 1;
    end
    if (bad) begin
      crc = crc ^ 16'h8001;
      tx_corrupted++;
    end

    for (int i = 0; i < 16; i++) begin
      tx_frame[TRAILER_FIRST + i]      = {req[15-i], 1'b0};
      tx_frame[TRAILER_FIRST + 16 + i] = {sts[15-i], 1'b0};
      tx_frame[TRAILER_FIRST + 32 + i] = {crc[15-i], 1'b0};
    end
    if (verbose) $display("%t partner sends request %h status %h%s", $realtime, req, sts, bad ? " (bad CRC)" : "");
    tx_last_req = req;
    tx_trailer_req = req;
    tx_trailer_bad = bad;
    tx_frames++;
    ->tx_trailer_ev;
  endfunction

  function automatic logic [1:0] filler(int lane);
    if (tx_mode == PM_MISSION) return 2'(pcs_count + lane);
    return 2'b00;
  endfunction

  // Returns the next symbol and sets frame_end when it is the last of a frame.
  function automatic logic [1:0] tx_next(int lane, ref bit frame_end);
    logic [1:0] sym;
    frame_end = 0;
    if (tx_pos < 0) begin
      if (tx_mode_req != PM_TRAIN) begin
        tx_mode = tx_mode_req;
        tx_prbs_restart = 1;
        return filler(lane);
      end
      if (tx_mode != PM_TRAIN) begin
        tx_mode = PM_TRAIN;
        tx_gap = (offset - lane + LANES) % LANES;
      end
      if (tx_gap > 0) begin
        tx_gap--;
        return filler(lane);
      end
      begin_frame();
      tx_pos = 0;
    end
    if (tx_pos == TRAILER_FIRST) build_trailer();
    sym = tx_frame[tx_pos];
    tx_pos++;
    if (tx_pos == FRAME_SYMS) begin
      tx_pos = -1;
      frame_end = 1;
      tx_gap = (offset - (lane + 1) + 2 * LANES) % LANES + LANES * extra_words;
      extra_words = 0;
    end
    return sym;
  endfunction

  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      tx_sym <= '0;
      tx_pos = -1;
      tx_gap = offset;
      tx_prbs_restart = 1;
      tx_mode = tx_mode_req;
    end else begin
      logic [223:0] word;
      bit           frame_end;
      bit           any_end;
      any_end = 0;
      for (int l = 0; l < LANES; l++) begin
        word[2*l +: 2] = tx_next(l, frame_end);
        if (frame_end) any_end = 1;
      end
      pcs_count = pcs_count + 2'd1;
      tx_sym <= word;

      // while we send no frames the other side cannot wait for our reply
      if (tx_mode != PM_TRAIN && cause_level != 16'h0000 && !cause_answered) begin
        cause_answered = 1;
        cause_answer_time = 0;
      end
      if (any_end) begin
        tx_trailer_time = $realtime;
        // with a reply delay the first trailers after receipt still carry old statuses
        if (cause_level != 16'h0000 && tx_trailer_built > cause_time && !cause_answered) begin
          if (cause_trailers >= sts_delay) begin
            cause_answered = 1;
            cause_answer_time = $realtime;
          end
          cause_trailers++;
        end
        ->tx_frame_done_ev;
      end
    end
  end

  // RESPONDER

  function automatic logic [1:0] req_code(logic [15:0] req, int t);
    logic [1:0] code;
    code = req[2*t +: 2];
    return (code == REQ_RSVD) ? REQ_HOLD : code;
  endfunction

  function automatic int magnitude_sum();
    int sum;
    sum = 0;
    for (int t = 0; t < 4; t++) sum += (pc[t] < 0) ? -int'(pc[t]) : int'(pc[t]);
    return sum;
  endfunction

  function automatic void respond(logic [15:0] req);
    bit preset_now;
    bit preset_last;
    good_in_slot = 1;
    if (resp_frozen) return;
    if (!resp_last_known) begin
      resp_last_req = req;
      resp_last_known = 1;
      return;
    end
    preset_now = req[REQ_PRESET_BIT];
    preset_last = resp_last_req[REQ_PRESET_BIT];

    if (preset_now) begin
      if (!preset_last) begin
        int index;
        index = req[REQ_PIDX_LSB +: 2];
        for (int t = 0; t < 4; t++) begin
          pc[t] = preset_tab[index][t];
          p_sts[t] = STS_UPDATED;
        end
        pc_valid = 1;
        fallback_refusing = 0;
        resp_applied++;
        resp_edges++;
        resp_time = $realtime;
      end
    end else begin
      int sum;
      if (preset_last)
        for (int t = 0; t < 4; t++) p_sts[t] = STS_NOT_UPD;
      sum = magnitude_sum();
      for (int t = 0; t < 4; t++) begin
        logic [1:0] code;
        logic [1:0] last;
        code = req_code(req, t);
        last = req_code(resp_last_req, t);
        if (code == REQ_HOLD) begin
          p_sts[t] = STS_NOT_UPD;
        end else if (last == REQ_HOLD) begin
          resp_edges++;
          resp_time = $realtime;
          if (!pc_valid || fallback_refusing) begin
            p_sts[t] = STS_NOT_UPD;
          end else if (force_answer[t] != 2'b00) begin
            p_sts[t] = force_answer[t];
          end else if (code == REQ_INC) begin
            if (pc[t] >= lim_max[t] || (pc[t] >= 0 && sum >= sum_max)) begin
              p_sts[t] = STS_MAXIMUM;
            end else begin
              sum += (pc[t] >= 0) ? 1 : -1;
              pc[t] = pc[t] + 7'sd1;
              p_sts[t] = STS_UPDATED;
              resp_applied++;
            end
          end else begin
            if (pc[t] <= lim_min[t] || (pc[t] <= 0 && sum >= sum_max)) begin
              p_sts[t] = STS_MINIMUM;
            end else begin
              sum += (pc[t] <= 0) ? 1 : -1;
              pc[t] = pc[t] - 7'sd1;
              p_sts[t] = STS_UPDATED;
              resp_applied++;
            end
          end
        end
      end
    end
    resp_last_req = req;
    ->resp_ev;
  endfunction

  // The partner counts as training while it sends training frames without
  // READY. A fallback reports not updated and keeps the last request, and
  // tap edges are refused until a preset has been served.
  function automatic void slot_end();
    bit good;
    good = good_in_slot;
    good_in_slot = 0;
    if (good || tx_mode_req != PM_TRAIN || ready) begin
      fallback_count = 0;
      fallen = 0;
      return;
    end
    if (fallback_count < 65535) fallback_count++;
    if (fallback_slots == 0 || fallen || fallback_count < fallback_slots) return;
    for (int t = 0; t < 4; t++) begin
      pc[t] = recovery_preset[t];
      p_sts[t] = STS_NOT_UPD;
    end
    pc_valid = 1;
    fallback_refusing = 1;
    fallen = 1;
    fallbacks++;
    fallback_time = $realtime;
    $display("%t partner falls back to its recovery preset %0d %0d %0d %0d", $realtime, pc[0], pc[1], pc[2], pc[3]);
    ->fallback_ev;
  endfunction

  // RECEIVER

  function automatic void rx_eval_frame();
    logic [31:0] marker;
    logic [15:0] req;
    logic [15:0] sts;
    logic [15:0] crc;
    bit          marker_ok;
    bit          good;
    for (int s = 0; s < MARKER_LEN; s++) marker[31-s] = rx_frame[s][1];
    for (int i = 0; i < 16; i++) begin
      req[15-i] = rx_frame[TRAILER_FIRST + i][1];
      sts[15-i] = rx_frame[TRAILER_FIRST + 16 + i][1];
      crc[15-i] = rx_frame[TRAILER_FIRST + 32 + i][1];
    end
    marker_ok = (marker == MARKER);
    good = marker_ok && (crc == crc16({req, sts}));
    if (good) begin
      if (req != rx_seen_req) rx_same_frames = 0;
      else rx_same_frames++;
      rx_seen_req = req;
      if (req != 16'h0000) rx_prev_level = req;
      if (rx_drop_next > 0) begin
        good = 0;
        rx_drop_next--;
      end else if (rx_same_frames < 32) begin
        if (req != 16'h0000 && rx_drop_req_mask[rx_same_frames]) good = 0;
        if (req == 16'h0000 && rx_prev_level != 16'h0000 && rx_drop_hold_mask[rx_same_frames]) good = 0;
      end
      if (!good) rx_dropped++;
    end

    case (rx_state)
      RX_CAND: begin
        if (!marker_ok) rx_state = RX_SEARCH;
        else if (!good) rx_good_run = 0;
        else begin
          rx_good_run++;
          if (rx_good_run >= LOCK_GOOD) begin
            rx_state = RX_LOCK;
            rx_bad_run = 0;
            rx_lock_count++;
          end
        end
      end
      RX_LOCK: begin
        if (good) rx_bad_run = 0;
        else begin
          if (marker_ok) rx_crc_errors++;
          rx_bad_run++;
          if (rx_bad_run >= LOSS_BAD) begin
            rx_state = RX_SEARCH;
            rx_loss_count++;
          end
        end
      end
      default: ;
    endcase
    rx_locked = (rx_state == RX_LOCK);

    if (verbose) $display("%t partner receives request %h status %h%s", $realtime, req, sts,
                          good ? "" : " (bad)");
    if (good && rx_state == RX_LOCK) begin
      if (req != 16'h0000 && req != cause_level) begin
        cause_level = req;
        cause_time = $realtime;
        cause_answered = 0;
        cause_trailers = 0;
      end else if (req == 16'h0000 && cause_level != 16'h0000) begin
        // Our reply needs a few cycles at the other side (front end, deframer
        // and engine) before its framer samples the fields at word 9.
        if (check_causality && (!cause_answered
            || cause_answer_time + reply_margin * word_period > rx_frame_start + other_capture * word_period)) begin
          if (causality_exempt > 0) causality_exempt--;
          else begin
            causality_errors++;
            $error("request %h dropped at %0t before our reply to it could have arrived", cause_level, $realtime);
          end
        end
        cause_level = 16'h0000;
      end
      rx_req = req;
      rx_sts = sts;
      rx_good_start = rx_frame_start;
      rx_good_count++;
      if (log_enable) begin
        log_start.push_back(rx_frame_start);
        log_sts.push_back(sts);
        log_req.push_back(req);
      end
      respond(req);

      // Our training frames seen for a while in mission act as a PCS link
      // fault and make the partner retrain.
      if (tx_mode_req == PM_MISSION) begin
        mission_frames++;
        if (retrain_on_frames && mission_frames > 8) restart();
      end else begin
        mission_frames = 0;
      end
      ->rx_good_ev;
    end else if (!good) begin
      rx_bad_count++;
    end
  endfunction

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rx_state = RX_SEARCH;
      rx_pos = 0;
      rx_shift = 0;
      rx_locked = 0;
      resp_last_known = 0;
      pc_valid = 0;
      for (int t = 0; t < 4; t++) p_sts[t] = STS_NOT_UPD;
      fallback_count = 0;
      fallen = 0;
      fallback_refusing = 0;
      good_in_slot = 0;
      slot_phase = 0;
    end else begin
      rx_prev_word_time = rx_word_time;
      rx_word_time = $realtime;
      for (int l = 0; l < LANES; l++) begin
        logic [1:0] sym;
        sym = rx_sym[2*l +: 2];
        rx_shift = {rx_shift[30:0], sym[1]};
        if (rx_state == RX_SEARCH) begin
          if (rx_shift == MARKER) begin
            rx_state = RX_CAND;
            rx_good_run = 0;
            rx_pos = MARKER_LEN;
            rx_start_lane = (l - (MARKER_LEN - 1) + LANES) % LANES;
            rx_frame_start = (l >= MARKER_LEN - 1) ? rx_word_time : rx_prev_word_time;
            for (int s = 0; s < MARKER_LEN; s++) rx_frame[s] = {MARKER[31-s], 1'b0};
          end
        end else begin
          if (rx_pos == 0) rx_frame_start = rx_word_time;
          rx_frame[rx_pos] = sym;
          rx_pos++;
          if (rx_pos == FRAME_SYMS) begin
            rx_pos = 0;
            rx_eval_frame();
          end
        end
      end
      slot_phase++;
      if (slot_phase == FRAME_WORDS) begin
        slot_phase = 0;
        slot_end();
      end
    end
  end

  // CONTROLS

  function automatic void set_offset(int lane);
    offset = lane;
  endfunction

  function automatic void delay_words(int words);
    extra_words = words;
  endfunction

  function automatic void set_mode(int mode);
    tx_mode_req = mode;
  endfunction

  function automatic void go_silent();
    tx_mode_req = PM_SILENT;
  endfunction

  function automatic void resume();
    tx_mode_req = PM_TRAIN;
  endfunction

  function automatic void set_ready(bit value);
    ready = value;
  endfunction

  // A partner restart drops READY and returns to training frames. Its
  // responder keeps serving, as ours does.
  function automatic void restart();
    ready = 0;
    tx_req = 16'h0000;
    tx_mode_req = PM_TRAIN;
    restarts++;
  endfunction

  function automatic logic [1:0] status_of(logic [15:0] sts, int t);
    return sts[2*t +: 2];
  endfunction

  // REQUEST GENERATOR

  // Waits for a good frame whose status for every tap in the mask is not
  // updated (want_clear) or anything else; times out after a number of frames
  // sent by the partner.
  task automatic wait_status(input logic [3:0] taps, input bit want_clear, input int timeout,
                             output bit ok, output logic [15:0] sts);
    int unsigned start_frames;
    int unsigned seen;
    start_frames = tx_frames;
    seen = rx_good_count;
    ok = 0;
    sts = rx_sts;
    while (int'(tx_frames - start_frames) < timeout) begin
      @(rx_good_ev or tx_trailer_ev);
      if (rx_good_count != seen) begin
        bit match;
        seen = rx_good_count;
        sts = rx_sts;
        match = 1;
        for (int t = 0; t < 4; t++)
          if (taps[t] && ((status_of(sts, t) == STS_NOT_UPD) != want_clear)) match = 0;
        if (match) begin
          ok = 1;
          return;
        end
      end
    end
  endtask

  task automatic wait_with_retries(input logic [3:0] taps, input bit want_clear,
                                   output bit ok, output logic [15:0] sts);
    int retries;
    retries = 0;
    forever begin
      wait_status(taps, want_clear, req_timeout, ok, sts);
      if (ok) return;
      timeouts++;
      if (retries >= req_retries) return;
      retries++;
      retries_done++;
    end
  endtask

  task automatic wait_tx_frames(input int frames);
    repeat (frames) @(tx_trailer_ev);
  endtask

  task automatic wait_good_frames(input int frames);
    repeat (frames) @(rx_good_ev);
  endtask

  // Initial hold: hold for the minimum time, then wait for all four taps not updated.
  task automatic hs_init(output bit ok);
    logic [15:0] sts;
    tx_req = 16'h0000;
    wait_tx_frames(hold_min_frames);
    wait_with_retries(4'hF, 1, ok, sts);
  endtask

  // One four-phase handshake. Command codes follow the software request
  // register: 1 increment, 2 decrement, 3 preset. The result uses the
  // software result codes.
  task automatic hs_request(input int command, input int tap, input int index, output int result);
    logic [15:0] field;
    logic [3:0]  taps;
    logic [15:0] sts;
    bit          ok;
    if (command == CMD_PRESET) begin
      field = 16'h0000;
      field[REQ_PRESET_BIT] = 1'b1;
      field[REQ_PIDX_LSB +: 2] = 2'(index);
      taps = 4'hF;
    end else begin
      field = 16'h0000;
      field[2*tap +: 2] = (command == CMD_INC) ? REQ_INC : REQ_DEC;
      taps = 4'(1 << tap);
    end
    tx_req = field;
    wait_with_retries(taps, 0, ok, sts);
    if (!ok) begin
      tx_req = 16'h0000;
      result = RES_FAILED;
      return;
    end
    result = (command == CMD_PRESET) ? RES_UPDATED : int'(status_of(sts, tap));
    tx_req = 16'h0000;
    wait_with_retries(taps, 1, ok, sts);
    if (!ok) result = RES_FAILED;
    handshakes++;
  endtask

  // Sends a raw request field and waits until the first frame carrying it has
  // left the transmitter.
  task automatic send_field(input logic [15:0] field, output realtime sent_time);
    tx_req = field;
    forever begin
      @(tx_frame_done_ev);
      if (tx_trailer_req == field && !tx_trailer_bad) break;
    end
    sent_time = tx_trailer_time;
  endtask

  // Waits for good frames that started after a given time.
  task automatic wait_frames_after(input realtime since, input int frames, output logic [15:0] sts);
    int count;
    count = 0;
    while (count < frames) begin
      @(rx_good_ev);
      if (rx_good_start > since) count++;
    end
    sts = rx_sts;
  endtask

endmodule
