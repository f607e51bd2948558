// Training-frame deframer: marker search, lock, trailer alignment and CRC check.
module blt_deframer (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         search_restart,
    input  wire [223:0] afe_dec,
    input  wire [  3:0] cfg_lock_good,
    input  wire [  3:0] cfg_loss_bad,
    output wire         frame_good,
    output wire [ 15:0] rx_req_field,
    output wire [ 15:0] rx_sts_field,
    output wire         frame_end,
    output wire         frame_pending,
    output wire         locked,
    output wire         crc_error,
    output wire         lock_loss
);

  // The shared constants are not all used in every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "blt_frame.vh"
  `include "blt_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WINDOW_W = 2 * LANES;  // previous word, then current word
  localparam integer OFFSET_W = 7;
  localparam integer GROUP_W = 16;  // priority-encode and barrel-shift granule
  localparam integer GROUPS = LANES / GROUP_W;  // 7
  localparam integer GROUP_IDX_W = 3;
  localparam integer FINE_W = 4;
  localparam integer COARSE_W = TRAILER_LEN + GROUP_W - 1;  // 63
  localparam integer PHASE_W = 4;
  localparam integer COUNT_W = 4;
  localparam integer FLUSH_W = 2;

  // DEFRAMER STATES
  localparam [1:0] DFR_SEARCH = 2'd0;
  localparam [1:0] DFR_CANDIDATE = 2'd1;
  localparam [1:0] DFR_LOCKED = 2'd2;

  // Frame phase, counted in words from the window whose previous word holds the marker.
  // The candidate is entered three cycles after that window is in the input stage, the
  // match vector of the next marker window is read in phase 1, and the CRC result of
  // the trailer window (eleven words after the marker window) is ready in phase 2.
  localparam [PHASE_W-1:0] PHASE_ENTRY = 4'd3;
  localparam [PHASE_W-1:0] PHASE_MARKER = 4'd1;
  localparam [PHASE_W-1:0] PHASE_RESULT = 4'd2;
  localparam integer LAST_WORD = FRAME_WORDS - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = LAST_WORD[PHASE_W-1:0];

  // A restart skips the three windows already in the pipeline, which may hold words
  // from before the clock was gated.
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = 2'd3;

  // Marker bit order in the window: symbol 0 (bit 31) at the lowest position
  function [MARKER_LEN-1:0] reverse_marker;
    input [MARKER_LEN-1:0] value;
    integer index;
    begin
      for (index = 0; index < MARKER_LEN; index = index + 1) begin
        reverse_marker[index] = value[MARKER_LEN-1-index];
      end
    end
  endfunction

  localparam [MARKER_LEN-1:0] MARKER_WINDOW = reverse_marker(MARKER);

  // INPUT STAGE
  reg     [LANES-1:0] word_s1;
  reg     [LANES-1:0] last_word_s1;
  reg     [LANES-1:0] pam2_bits;
  integer             lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pam2_bits[lane] = afe_dec[SYM_W*lane+1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_s1      <= {LANES{1'b0}};
      last_word_s1 <= {LANES{1'b0}};
    end else begin
      word_s1      <= pam2_bits;
      last_word_s1 <= word_s1;
    end
  end

  wire    [WINDOW_W-1:0] window = {word_s1, last_word_s1};

  // MARKER COMPARE
  reg     [   LANES-1:0] match;
  reg     [   LANES-1:0] match_s2;
  integer                offset;

  always @(*) begin
    for (offset = 0; offset < LANES; offset = offset + 1) begin
      match[offset] = (window[offset+:MARKER_LEN] == MARKER_WINDOW);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s2 <= {LANES{1'b0}};
    end else begin
      match_s2 <= match;
    end
  end

  // PRIORITY ENCODE, LOWEST OFFSET
  reg     [       GROUPS-1:0] group_any;
  reg     [FINE_W*GROUPS-1:0] group_low;
  reg     [  GROUP_IDX_W-1:0] first_group;
  reg     [       FINE_W-1:0] first_low;
  reg                         found_s3;
  reg     [     OFFSET_W-1:0] found_offset_s3;
  integer                     group;
  integer                     bit_index;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group] = |match_s2[GROUP_W*group+:GROUP_W];
      group_low[FINE_W*group+:FINE_W] = {FINE_W{1'b0}};
      for (bit_index = GROUP_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (match_s2[GROUP_W*group+bit_index]) begin
          group_low[FINE_W*group+:FINE_W] = bit_index[FINE_W-1:0];
        end
      end
    end
    first_group = {GROUP_IDX_W{1'b0}};
    first_low   = {FINE_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any[group]) begin
        first_group = group[GROUP_IDX_W-1:0];
        first_low   = group_low[FINE_W*group+:FINE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_s3        <= 1'b0;
      found_offset_s3 <= {OFFSET_W{1'b0}};
    end else begin
      found_s3        <= |group_any;
      found_offset_s3 <= {first_group, first_low};
    end
  end

  // FRAME CONTROL REGISTERS
  reg     [            1:0] state_q;
  reg     [   OFFSET_W-1:0] offset_q;
  reg     [    PHASE_W-1:0] phase_q;

  // TRAILER BARREL SHIFT
  // The trailer starts at window position TRAILER_LANE + offset. The first stage
  // shifts by whole groups of the offset and the second by the rest.
  wire    [GROUP_IDX_W-1:0] coarse_shift = offset_q[OFFSET_W-1:FINE_W];
  wire    [     FINE_W-1:0] fine_shift = offset_q[FINE_W-1:0];
  reg     [   COARSE_W-1:0] coarse;
  reg     [TRAILER_LEN-1:0] trailer;
  reg     [   COARSE_W-1:0] coarse_s2;
  reg     [TRAILER_LEN-1:0] trailer_s3;
  integer                   coarse_step;
  integer                   fine_step;

  always @(*) begin
    coarse = {COARSE_W{1'b0}};
    for (coarse_step = 0; coarse_step < GROUPS; coarse_step = coarse_step + 1) begin
      if (coarse_shift == coarse_step[GROUP_IDX_W-1:0]) begin
        coarse = window[TRAILER_LANE+GROUP_W*coarse_step+:COARSE_W];
      end
    end
  end

  always @(*) begin
    trailer = {TRAILER_LEN{1'b0}};
    for (fine_step = 0; fine_step < GROUP_W; fine_step = fine_step + 1) begin
      if (fine_shift == fine_step[FINE_W-1:0]) begin
        trailer = coarse_s2[fine_step+:TRAILER_LEN];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_s2  <= {COARSE_W{1'b0}};
      trailer_s3 <= {TRAILER_LEN{1'b0}};
    end else begin
      coarse_s2  <= coarse;
      trailer_s3 <= trailer;
    end
  end

  // CRC CHECK
  // Window position TRAILER_LANE + offset carries request bit 15.
  reg     [3*FIELD_W-1:0] trailer_fields;
  integer                 symbol;

  always @(*) begin
    for (symbol = 0; symbol < TRAILER_LEN; symbol = symbol + 1) begin
      trailer_fields[TRAILER_LEN-1-symbol] = trailer_s3[symbol];
    end
  end

  wire [FIELD_W-1:0] received_request = trailer_fields[3*FIELD_W-1:2*FIELD_W];
  wire [FIELD_W-1:0] received_status = trailer_fields[2*FIELD_W-1:FIELD_W];
  wire [FIELD_W-1:0] received_crc = trailer_fields[FIELD_W-1:0];
  wire [FIELD_W-1:0] computed_crc;

  blt_crc16 u_crc16 (
      .data({received_request, received_status}),
      .crc (computed_crc)
  );

  reg               crc_ok_s4;
  reg [FIELD_W-1:0] request_s4;
  reg [FIELD_W-1:0] status_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_ok_s4  <= 1'b0;
      request_s4 <= {FIELD_W{1'b0}};
      status_s4  <= {FIELD_W{1'b0}};
    end else begin
      crc_ok_s4  <= (computed_crc == received_crc);
      request_s4 <= received_request;
      status_s4  <= received_status;
    end
  end

  // LOCK STATE MACHINE
  reg [COUNT_W-1:0] good_count_q;
  reg [COUNT_W-1:0] bad_count_q;
  reg marker_now_q;  // marker of the frame now arriving
  reg marker_frame_q;  // marker of the frame whose trailer is checked
  reg frame_good_q;
  reg frame_end_q;
  reg crc_error_q;
  reg lock_loss_q;
  reg [FIELD_W-1:0] request_q;
  reg [FIELD_W-1:0] status_q;
  reg [FLUSH_W-1:0] flush_q;

  // A threshold of 0 acts as 1.
  wire [COUNT_W-1:0] lock_good_limit = (cfg_lock_good == {COUNT_W{1'b0}}) ?
      {{COUNT_W - 1{1'b0}}, 1'b1} : cfg_lock_good;
  wire [COUNT_W-1:0] loss_bad_limit = (cfg_loss_bad == {COUNT_W{1'b0}}) ?
      {{COUNT_W - 1{1'b0}}, 1'b1} : cfg_loss_bad;
  wire [COUNT_W:0] good_count_next = {1'b0, good_count_q} + 1'b1;
  wire [COUNT_W:0] bad_count_next = {1'b0, bad_count_q} + 1'b1;
  wire lock_reached = (good_count_next >= {1'b0, lock_good_limit});
  wire loss_reached = (bad_count_next >= {1'b0, loss_bad_limit});

  reg expected_match;
  integer position;

  always @(*) begin
    expected_match = 1'b0;
    for (position = 0; position < LANES; position = position + 1) begin
      if (offset_q == position[OFFSET_W-1:0]) begin
        expected_match = match_s2[position];
      end
    end
  end

  wire result_due = (state_q != DFR_SEARCH) && (phase_q == PHASE_RESULT);
  wire frame_ok = marker_frame_q && crc_ok_s4;
  wire search_again = result_due && !frame_ok &&
      ((state_q == DFR_CANDIDATE) ? !marker_frame_q : loss_reached);
  wire enter_candidate = found_s3 && (flush_q == {FLUSH_W{1'b0}}) &&
      ((state_q == DFR_SEARCH) || search_again);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= DFR_SEARCH;
      offset_q       <= {OFFSET_W{1'b0}};
      phase_q        <= {PHASE_W{1'b0}};
      good_count_q   <= {COUNT_W{1'b0}};
      bad_count_q    <= {COUNT_W{1'b0}};
      marker_now_q   <= 1'b0;
      marker_frame_q <= 1'b0;
      frame_good_q   <= 1'b0;
      frame_end_q    <= 1'b0;
      crc_error_q    <= 1'b0;
      lock_loss_q    <= 1'b0;
      request_q      <= {FIELD_W{1'b0}};
      status_q       <= {FIELD_W{1'b0}};
      flush_q        <= {FLUSH_W{1'b0}};
    end else begin
      frame_good_q <= 1'b0;
      frame_end_q  <= 1'b0;
      crc_error_q  <= 1'b0;
      lock_loss_q  <= 1'b0;

      // Frame phase
      if (phase_q == PHASE_LAST) begin
        phase_q <= {PHASE_W{1'b0}};
      end else begin
        phase_q <= phase_q + 1'b1;
      end

      // Expected marker check
      if (phase_q == PHASE_MARKER) begin
        marker_now_q   <= expected_match;
        marker_frame_q <= marker_now_q;
      end

      if (search_restart) begin
        flush_q <= FLUSH_CYCLES;
      end else if (flush_q != {FLUSH_W{1'b0}}) begin
        flush_q <= flush_q - 1'b1;
      end

      if (search_restart) begin
        state_q      <= DFR_SEARCH;
        good_count_q <= {COUNT_W{1'b0}};
        bad_count_q  <= {COUNT_W{1'b0}};
      end else begin
        if (result_due) begin
          frame_end_q <= 1'b1;
          if (state_q == DFR_CANDIDATE) begin
            if (!frame_ok) begin
              good_count_q <= {COUNT_W{1'b0}};
            end else if (lock_reached) begin
              state_q      <= DFR_LOCKED;
              good_count_q <= {COUNT_W{1'b0}};
            end else begin
              good_count_q <= good_count_next[COUNT_W-1:0];
            end
          end else if (frame_ok) begin
            frame_good_q <= 1'b1;
            request_q    <= request_s4;
            status_q     <= status_s4;
            bad_count_q  <= {COUNT_W{1'b0}};
          end else begin
            crc_error_q <= marker_frame_q;
            lock_loss_q <= loss_reached;
            if (loss_reached) begin
              bad_count_q <= {COUNT_W{1'b0}};
            end else begin
              bad_count_q <= bad_count_next[COUNT_W-1:0];
            end
          end
          if (search_again) begin
            state_q <= DFR_SEARCH;
          end
        end

        // The window after a failed trailer is searched at once.
        if (enter_candidate) begin
          state_q      <= DFR_CANDIDATE;
          offset_q     <= found_offset_s3;
          phase_q      <= PHASE_ENTRY;
          marker_now_q <= 1'b1;
          good_count_q <= {COUNT_W{1'b0}};
          bad_count_q  <= {COUNT_W{1'b0}};
        end
      end
    end
  end

  // OUTPUTS
  assign frame_good    = frame_good_q;
  assign rx_req_field  = request_q;
  assign rx_sts_field  = status_q;
  assign frame_end     = frame_end_q;
  assign frame_pending = (state_q != DFR_SEARCH);
  assign locked        = (state_q == DFR_LOCKED);
  assign crc_error     = crc_error_q;
  assign lock_loss     = lock_loss_q;

  // Decision LSBs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, afe_dec};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
