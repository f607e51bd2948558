`timescale 1ps / 1fs

module tb_deframer;

  localparam realtime PERIOD = 2108.0;
  localparam int LANES = 112;
  localparam int FRAME_SYMS = 1344;
  localparam int FRAME_WORDS = 12;
  localparam int MARKER_SYMS = 32;
  localparam int TRAILER_FIRST = 1296;
  localparam logic [31:0] MARKER = 32'hECC7_8A4A;
  localparam int RESULT_LIMIT = 6;  // cycles from the last trailer word to the result

  localparam int SEARCH = 0;
  localparam int CANDIDATE = 1;
  localparam int LOCKED = 2;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         search_restart = 1'b0;
  logic [223:0] afe_dec = '0;
  logic [  3:0] cfg_lock_good = 4'd3;
  logic [  3:0] cfg_loss_bad = 4'd4;
  logic         frame_good;
  logic [ 15:0] rx_req_field;
  logic [ 15:0] rx_sts_field;
  logic         frame_end;
  logic         frame_pending;
  logic         locked;
  logic         crc_error;
  logic         lock_loss;

  int           errors = 0;

  initial forever #(PERIOD / 2.0) clk = ~clk;

  blt_deframer dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .search_restart(search_restart),
      .afe_dec       (afe_dec),
      .cfg_lock_good (cfg_lock_good),
      .cfg_loss_bad  (cfg_loss_bad),
      .frame_good    (frame_good),
      .rx_req_field  (rx_req_field),
      .rx_sts_field  (rx_sts_field),
      .frame_end     (frame_end),
      .frame_pending (frame_pending),
      .locked        (locked),
      .crc_error     (crc_error),
      .lock_loss     (lock_loss)
  );

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%s", what);
    end
  endfunction

  // CRC-16, BIT SERIAL
  function automatic logic [15:0] crc16(input logic [15:0] request, input logic [15:0] status);
    logic [31:0] data;
    logic [15:0] value;
    logic        feedback;
    data  = {request, status};
    value = 16'hFFFF;
    for (int n = 31; n >= 0; n--) begin
      feedback = value[15] ^ data[n];
      value    = value << 1;
      if (feedback) value = value ^ 16'h1021;
    end
    return value;
  endfunction

  // SYMBOL STREAM
  // One PAM4 level per symbol, lane 0 of word w is symbol 112 w.
  byte unsigned levels            [    $];
  bit           restart_plan      [    $];
  byte          lock_plan         [    $];  // -1 keeps the configuration
  byte          loss_plan         [    $];
  int           offset_first_good [LANES];
  int           frames_sent = 0;
  int           clean_symbols = 0;
  int           forced_restarts   [    $];  // words at which the search is restarted

  function automatic byte unsigned pam2_level(input bit value);
    return value ? byte'(2 + $urandom_range(0, 1)) : byte'($urandom_range(0, 1));
  endfunction

  function automatic void push_random(input int count);
    repeat (count) levels.push_back(byte'($urandom_range(0, 3)));
  endfunction

  function automatic void push_bits(input logic [31:0] value, input int count);
    for (int k = count - 1; k >= 0; k--) levels.push_back(pam2_level(value[k]));
  endfunction

  // Kinds: 0 clean, 1 trailer bit flipped, 2 marker bit flipped, 3 both, 4 with a decoy marker
  function automatic void push_frame(input int kind);
    int          start;
    logic [15:0] request;
    logic [15:0] status;
    int          flip;
    int          decoy;
    start   = levels.size();
    request = 16'($urandom);
    status  = 16'($urandom);
    push_bits(MARKER, MARKER_SYMS);
    push_random(TRAILER_FIRST - MARKER_SYMS);
    push_bits({16'd0, request}, 16);
    push_bits({16'd0, status}, 16);
    push_bits({16'd0, crc16(request, status)}, 16);
    if (kind == 1 || kind == 3) begin
      flip = start + TRAILER_FIRST + $urandom_range(0, 47);
      levels[flip] = levels[flip] ^ 8'd2;
    end
    if (kind == 2 || kind == 3) begin
      flip = start + $urandom_range(0, MARKER_SYMS - 1);
      levels[flip] = levels[flip] ^ 8'd2;
    end
    if (kind == 4) begin
      decoy = start + $urandom_range(MARKER_SYMS, TRAILER_FIRST - MARKER_SYMS);
      for (int k = 0; k < MARKER_SYMS; k++) levels[decoy+k] = pam2_level(MARKER[31-k]);
    end
    frames_sent++;
  endfunction

  function automatic void push_gap_to(input int offset, input bit decoy);
    int gap;
    gap = (offset - (levels.size() % LANES) + LANES) % LANES + LANES * $urandom_range(0, 1);
    if (decoy && gap >= MARKER_SYMS) begin
      push_random($urandom_range(0, gap - MARKER_SYMS));
      push_bits(MARKER, MARKER_SYMS);
      gap = (offset - (levels.size() % LANES) + LANES) % LANES;
    end
    push_random(gap);
  endfunction

  function automatic bit pam2_at(input int symbol);
    if (symbol < 0 || symbol >= levels.size()) return 1'b0;
    return levels[symbol][1];
  endfunction

  function automatic logic [223:0] word_at(input int index);
    logic [223:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      int symbol;
      symbol = index * LANES + lane;
      word[2*lane+:2] = (symbol >= 0 && symbol < levels.size()) ? 2'(levels[symbol]) : 2'd0;
    end
    return word;
  endfunction

  // REFERENCE DECODER
  // Works on the symbol stream. Window t has word t - 1 as its previous word. The design
  // registers the input, so window t is searched at edge t + 3 and its trailer result
  // appears at edge t + 4.
  int          ref_state = SEARCH;
  int          ref_start = 0;  // first symbol of the expected frame
  int          ref_good = 0;
  int          ref_bad = 0;
  int          ref_search_from = 0;
  bit          exp_good;
  bit          exp_end;
  bit          exp_crc_error;
  bit          exp_loss;
  logic [15:0] exp_request = 16'd0;
  logic [15:0] exp_status = 16'd0;
  int          count_good = 0;
  int          count_end = 0;
  int          count_crc = 0;
  int          count_loss = 0;
  int          count_lock = 0;
  int          count_restart = 0;

  function automatic bit marker_at(input int start);
    for (int k = 0; k < MARKER_SYMS; k++) if (pam2_at(start + k) != MARKER[31-k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [15:0] field_at(input int first);
    logic [15:0] value;
    for (int k = 0; k < 16; k++) value[15-k] = pam2_at(first + k);
    return value;
  endfunction

  function automatic void try_search(input int window);
    if (window < ref_search_from) return;
    for (int lane = 0; lane < LANES; lane++) begin
      if (marker_at((window - 1) * LANES + lane)) begin
        ref_state = CANDIDATE;
        ref_start = (window - 1) * LANES + lane;
        ref_good  = 0;
        ref_bad   = 0;
        return;
      end
    end
  endfunction

  function automatic void decide_frame(input int edge_index, input int lock_limit,
                                       input int loss_limit);
    bit          marker_ok;
    bit          crc_ok;
    bit          good;
    bit          to_search;
    logic [15:0] request;
    logic [15:0] status;
    logic [15:0] crc;
    int          last_word;
    int          offset;
    marker_ok = marker_at(ref_start);
    request   = field_at(ref_start + TRAILER_FIRST);
    status    = field_at(ref_start + TRAILER_FIRST + 16);
    crc       = field_at(ref_start + TRAILER_FIRST + 32);
    crc_ok    = (crc16(request, status) == crc);
    good      = marker_ok && crc_ok;
    last_word = (ref_start + FRAME_SYMS - 1) / LANES;
    offset    = ref_start % LANES;
    to_search = 1'b0;
    check(edge_index <= last_word + RESULT_LIMIT, $sformatf(
          "result at edge %0d, last trailer word %0d", edge_index, last_word));
    exp_end = 1'b1;
    count_end++;
    if (ref_state == CANDIDATE) begin
      if (good) begin
        if (ref_good + 1 >= lock_limit) begin
          ref_state = LOCKED;
          ref_good  = 0;
          count_lock++;
        end else begin
          ref_good++;
        end
      end else begin
        ref_good  = 0;
        to_search = !marker_ok;
      end
    end else begin
      if (good) begin
        exp_good    = 1'b1;
        exp_request = request;
        exp_status  = status;
        ref_bad     = 0;
        count_good++;
        if (offset_first_good[offset] < 0) offset_first_good[offset] = edge_index;
      end else begin
        exp_crc_error = marker_ok;
        if (marker_ok) count_crc++;
        if (ref_bad + 1 >= loss_limit) begin
          exp_loss  = 1'b1;
          to_search = 1'b1;
          ref_bad   = 0;
          count_loss++;
        end else begin
          ref_bad++;
        end
      end
    end
    if (to_search) begin
      ref_state       = SEARCH;
      ref_search_from = edge_index - 3;
    end else begin
      ref_start = ref_start + FRAME_SYMS;
    end
  endfunction

  function automatic void reference_edge(input int edge_index, input bit restart,
                                         input logic [3:0] lock_good, input logic [3:0] loss_bad);
    int trailer_window;
    int lock_limit;
    int loss_limit;
    lock_limit    = (lock_good == 0) ? 1 : int'(lock_good);
    loss_limit    = (loss_bad == 0) ? 1 : int'(loss_bad);
    exp_good      = 1'b0;
    exp_end       = 1'b0;
    exp_crc_error = 1'b0;
    exp_loss      = 1'b0;
    if (restart) begin
      ref_state       = SEARCH;
      ref_good        = 0;
      ref_bad         = 0;
      ref_search_from = edge_index + 1;
      count_restart++;
      return;
    end
    if (ref_state != SEARCH) begin
      trailer_window = ref_start / LANES + FRAME_WORDS;
      if (edge_index - 4 == trailer_window) decide_frame(edge_index, lock_limit, loss_limit);
      else
        check(edge_index - 4 < trailer_window, $sformatf(
              "reference missed a trailer at edge %0d", edge_index));
    end
    if (ref_state == SEARCH) try_search(edge_index - 3);
  endfunction

  // STIMULUS PLAN
  int lock_base;
  int loss_base;
  int segments;

  function automatic void plan_stream();
    int offset;
    int frames;
    int kind;
    lock_base = $urandom_range(0, 4);
    loss_base = $urandom_range(0, 5);
    void'($value$plusargs("LOCK_GOOD=%d", lock_base));
    void'($value$plusargs("LOSS_BAD=%d", loss_base));
    segments = 40;
    void'($value$plusargs("SEGMENTS=%d", segments));
    push_random(3 * LANES);

    // Two markers in one word: the lower offset is taken first and fails
    for (int index = 0; index < 16; index++) begin
      int start;
      int decoy;
      offset = $urandom_range(2 * MARKER_SYMS, LANES - 1);
      push_gap_to(offset, 1'b0);
      push_random(2 * LANES);
      start = levels.size();
      forced_restarts.push_back(start / LANES - 2);
      frames = (lock_base == 0 ? 1 : lock_base) + 3;
      repeat (frames) push_frame(0);
      decoy = start - offset + $urandom_range(0, offset - MARKER_SYMS);
      for (int k = 0; k < MARKER_SYMS; k++) levels[decoy+k] = pam2_level(MARKER[31-k]);
    end

    // A restart in the cycle that the marker window is formed skips that marker
    for (int index = 0; index < 8; index++) begin
      int start;
      push_gap_to($urandom_range(0, LANES - 1), 1'b0);
      push_random(2 * LANES);
      start = levels.size();
      forced_restarts.push_back(start / LANES + 1);
      frames = (lock_base == 0 ? 1 : lock_base) + 3;
      repeat (frames) push_frame(0);
    end

    // Every offset once, clean until lock, then a few frames of any kind
    for (int index = 0; index < LANES; index++) begin
      offset = (index * 45 + 7) % LANES;
      push_gap_to(offset, 1'b0);
      frames = (lock_base == 0 ? 1 : lock_base) + (loss_base == 0 ? 1 : loss_base) + 3;
      repeat (frames) push_frame(0);
      repeat ($urandom_range(0, 3)) push_frame($urandom_range(0, 4));
    end

    clean_symbols = levels.size();

    // Random segments with errors, decoys, restarts and live threshold changes
    for (int index = 0; index < segments; index++) begin
      push_gap_to($urandom_range(0, LANES - 1), $urandom_range(0, 2) == 0);
      frames = $urandom_range(1, 24);
      repeat (frames) begin
        kind = $urandom_range(0, 19);
        push_frame(kind < 4 ? kind + 1 : 0);
      end
    end
    push_random(30 * LANES);
  endfunction

  function automatic void plan_controls(input int words, input int clean_words);
    for (int index = 0; index < words; index++) begin
      bit late;
      late = index >= clean_words;
      restart_plan.push_back((late && $urandom_range(0, 599
                             ) == 0) || (index inside {forced_restarts}));
      lock_plan.push_back((late && $urandom_range(0, 1999) == 0) ? byte'($urandom_range(0, 5
                          )) : -8'sd1);
      loss_plan.push_back((late && $urandom_range(0, 1999) == 0) ? byte'($urandom_range(0, 6
                          )) : -8'sd1);
    end
  endfunction

  // RUN
  initial begin
    int words;
    int clean_words;
    int missing;

    check(crc16(16'h0000, 16'h0000) == 16'h84C0, "reference CRC of zero fields is not 0x84C0");
    for (int lane = 0; lane < LANES; lane++) offset_first_good[lane] = -1;

    plan_stream();
    words       = (levels.size() + LANES - 1) / LANES;
    // Restarts and threshold changes are kept out of the phase that covers every offset.
    clean_words = clean_symbols / LANES;
    plan_controls(words, clean_words);
    cfg_lock_good = 4'(lock_base);
    cfg_loss_bad  = 4'(loss_base);
    $display("deframer unit: %0d words, %0d frames, LOCK_GOOD %0d, LOSS_BAD %0d", words,
             frames_sent, lock_base, loss_base);

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int edge_index = 0; edge_index < words; edge_index++) begin
      afe_dec        = word_at(edge_index);
      search_restart = restart_plan[edge_index];
      if (lock_plan[edge_index] >= 0) cfg_lock_good = 4'(lock_plan[edge_index]);
      if (loss_plan[edge_index] >= 0) cfg_loss_bad = 4'(loss_plan[edge_index]);
      @(posedge clk);
      reference_edge(edge_index, search_restart, cfg_lock_good, cfg_loss_bad);
      @(negedge clk);
      check(frame_end === exp_end, $sformatf(
            "edge %0d: frame_end %b, expected %b", edge_index, frame_end, exp_end));
      check(frame_good === exp_good, $sformatf(
            "edge %0d: frame_good %b, expected %b", edge_index, frame_good, exp_good));
      check(crc_error === exp_crc_error, $sformatf(
            "edge %0d: crc_error %b, expected %b", edge_index, crc_error, exp_crc_error));
      check(lock_loss === exp_loss, $sformatf(
            "edge %0d: lock_loss %b, expected %b", edge_index, lock_loss, exp_loss));
      check(frame_pending === (ref_state != SEARCH), $sformatf(
            "edge %0d: frame_pending %b, reference state %0d", edge_index, frame_pending, ref_state
            ));
      check(locked === (ref_state == LOCKED), $sformatf(
            "edge %0d: locked %b, reference state %0d", edge_index, locked, ref_state));
      check(rx_req_field === exp_request && rx_sts_field === exp_status, $sformatf(
            "edge %0d: fields %h %h, expected %h %h",
            edge_index,
            rx_req_field,
            rx_sts_field,
            exp_request,
            exp_status
            ));
    end

    // Coverage of the stimulus itself
    missing = 0;
    for (int lane = 0; lane < LANES; lane++) if (offset_first_good[lane] < 0) missing++;
    check(missing == 0, $sformatf("%0d offsets never reached a good frame in lock", missing));
    check(count_crc > 0, "no CRC error in lock was produced");
    check(count_loss > 0, "no lock loss was produced");
    check(count_restart > 0, "no search restart was applied");

    $display(
        "deframer unit: %0d results, %0d good, %0d CRC errors, %0d locks, %0d losses, %0d restarts",
        count_end, count_good, count_crc, count_lock, count_loss, count_restart);
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
