module beq_dfe_formal (
    clk,
    rst_n,
    y_data,
    y_valid,
    y_level,
    y_isi,
    dac_code,
    thr_enable
);

  `include "beq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [16*BEQ_Y_W-1:0] y_data;
  input wire y_valid;
  input wire [BEQ_LEVEL_W-1:0] y_level;
  input wire [BEQ_ISI_W-1:0] y_isi;
  input wire [BEQ_CODE_W-1:0] dac_code;
  input wire thr_enable;

  localparam integer LANES = 16;
  localparam integer Y_ALL_W = LANES * BEQ_Y_W;
  localparam integer WORD_W = 1 + BEQ_LEVEL_W + BEQ_ISI_W + Y_ALL_W;
  localparam integer STAGES = 3;  // y taken at edge c + 1, word at the last stage until c + 4
  localparam integer WIDE = BEQ_Z_W;  // holds 4y and every threshold exactly

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // DFE
  wire [2*LANES-1:0] dfe_dec;
  wire [  LANES-1:0] dfe_err;
  wire [  LANES-1:0] dfe_esign;
  wire               dfe_valid;
  wire [        3:0] dfe_phase;
  wire [        1:0] dfe_prior;
  wire [BEQ_LEVEL_W-1:0] dfe_level;
  wire [  BEQ_ISI_W-1:0] dfe_isi;
  wire               thr_gate;

  beq_dfe #(
      .LANES(LANES)
  ) u_dfe (
      .clk         (clk),
      .rst_n       (rst_n),
      .y_data      (y_data),
      .y_valid     (y_valid),
      .y_level     (y_level),
      .y_isi       (y_isi),
      .dac_code    (dac_code),
      .thr_enable  (thr_enable),
      .dfe_dec     (dfe_dec),
      .dfe_err     (dfe_err),
      .dfe_esign   (dfe_esign),
      .dfe_valid   (dfe_valid),
      .dfe_phase   (dfe_phase),
      .dfe_prior   (dfe_prior),
      .dfe_sample_y(),
      .dfe_level   (dfe_level),
      .dfe_isi     (dfe_isi),
      .thr_gate    (thr_gate)
  );

  // WORD DELAY
  // Each word keeps its own L and P on the way to the serial slicer.
  reg [STAGES*WORD_W-1:0] word_q;

  always @(posedge clk) begin
    word_q <= {word_q[0+:(STAGES-1)*WORD_W], y_valid, y_level, y_isi, y_data};
  end

  wire [WORD_W-1:0] word = word_q[(STAGES-1)*WORD_W+:WORD_W];
  wire [BEQ_LEVEL_W-1:0] word_level = word[Y_ALL_W+BEQ_ISI_W+:BEQ_LEVEL_W];
  wire [BEQ_ISI_W-1:0] word_isi = word[Y_ALL_W+:BEQ_ISI_W];

  reg [STAGES-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {STAGES{1'b0}};
    else valid_q <= {valid_q[STAGES-2:0], y_valid};
  end

  wire word_valid = valid_q[STAGES-1];

  // SLICES OF EACH LANE
  // Lane l maps a(k-1) to its decision. The maps of the word at the first
  // stage travel with it, so the recursion below reads them unchanged.
  function automatic signed [WIDE-1:0] amplitude_times(input [1:0] index, input signed [WIDE-1:0] value);
    case (index)
      2'd0: amplitude_times = -(value + (value <<< 1));
      2'd1: amplitude_times = -value;
      2'd2: amplitude_times = value;
      default: amplitude_times = value + (value <<< 1);
    endcase
  endfunction

  // [z >= t] is taken as [4y >= P*a(k-1) + t], the same sum without the
  // subtraction.
  function automatic [1:0] slice(input signed [WIDE-1:0] scaled_y, input signed [WIDE-1:0] isi_term,
                                 input signed [WIDE-1:0] level_value);
    slice = {1'b0, scaled_y >= isi_term - (level_value <<< 1)} + {1'b0, scaled_y >= isi_term} +
        {1'b0, scaled_y >= isi_term + (level_value <<< 1)};
  endfunction

  wire [WORD_W-1:0] first_word = word_q[0+:WORD_W];
  wire signed [WIDE-1:0] first_isi = $signed(first_word[Y_ALL_W+:BEQ_ISI_W]);
  wire signed [WIDE-1:0] first_level = $signed({1'b0, first_word[Y_ALL_W+BEQ_ISI_W+:BEQ_LEVEL_W]});

  reg [8*LANES-1:0] maps_spec;
  reg [8*LANES-1:0] maps_second;
  reg [8*LANES-1:0] maps_last;
  reg signed [WIDE-1:0] first_y;

  always @* begin
    for (int lane = 0; lane < LANES; lane++) begin
      first_y = $signed(first_word[lane*BEQ_Y_W+:BEQ_Y_W]);
      for (int candidate = 0; candidate < 4; candidate++) begin
        maps_spec[8*lane+2*candidate+:2] = slice(
            first_y <<< BEQ_LEVEL_FRAC, amplitude_times(2'(candidate), first_isi), first_level);
      end
    end
  end

  // The word task walks the maps of the DFE itself, which the slice tasks
  // prove equal to those of the specification.
`ifdef SLICE_GROUP
  wire [8*LANES-1:0] maps_first = maps_spec;
`else
  wire [8*LANES-1:0] maps_first = u_dfe.maps;
`endif

  always @(posedge clk) begin
    maps_second <= maps_first;
    maps_last   <= maps_second;
  end

  // The prefix composes the maps of lane blocks first. Each lane of the
  // word at the second stage holds the walk from its block's first lane.
  localparam integer BLOCK = 1 << ($clog2(LANES) / 2);

  reg [8*LANES-1:0] blocks_second;
  reg [1:0] block_walk;

  always @* begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int candidate = 0; candidate < 4; candidate++) begin
        block_walk = 2'(candidate);
        for (int member = (lane / BLOCK) * BLOCK; member <= lane; member++) begin
          block_walk = maps_second[8*member+2*block_walk+:2];
        end
        blocks_second[8*lane+2*candidate+:2] = block_walk;
      end
    end
  end

  // SERIAL RECURSION
  // a(k-1) of lane 0 is the last decision of the last valid word. The
  // table holds the recursion from each a(k-1) of lane 0.
  reg [1:0] last_q;
  reg [8*LANES-1:0] table_serial;
  reg [2*LANES-1:0] dec_serial;
  reg [1:0] prior;

  always @* begin
    for (int candidate = 0; candidate < 4; candidate++) begin
      prior = 2'(candidate);
      for (int lane = 0; lane < LANES; lane++) begin
        prior = maps_last[8*lane+2*prior+:2];
        table_serial[8*lane+2*candidate+:2] = prior;
      end
    end

    prior = last_q;
    for (int lane = 0; lane < LANES; lane++) begin
      prior = maps_last[8*lane+2*prior+:2];
      dec_serial[2*lane+:2] = prior;
    end
  end

  // EXPECTED PORT, EDGE C + 4
  reg [2*LANES-1:0] dec_expected;
  reg [1:0] prior_expected;
  reg [BEQ_LEVEL_W-1:0] level_expected;
  reg [BEQ_ISI_W-1:0] isi_expected;
  reg valid_expected;
  reg [3:0] phase_expected;

  always @(posedge clk) begin
    dec_expected   <= dec_serial;
    prior_expected <= last_q;
    level_expected <= word_level;
    isi_expected   <= word_isi;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q         <= 2'd0;
      valid_expected <= 1'b0;
      phase_expected <= 4'd0;
    end else begin
      valid_expected <= word_valid;
      phase_expected <= phase_expected + word_valid;
      if (word_valid) last_q <= dec_serial[2*LANES-2+:2];
    end
  end

  // The datapath flops have no reset, so a word from power-up leaves after
  // four edges.
  reg [2:0] age = 3'd0;

  always @(posedge clk) if (age != 3'd4) age <= age + 3'd1;

  // SLICE MAPS
  // A solver takes the 192 compares of a word far faster a few lanes at a
  // time, so each group of four lanes is proved alone (SLICE_GROUP).
`ifdef SLICE_GROUP
  always @* if (age >= 3'd1) assert (u_dfe.maps[32*`SLICE_GROUP+:32] == maps_spec[32*`SLICE_GROUP+:32]);
`else

  // PROPERTIES
  always @* begin
    if (!first && rst_n) begin
      assert (dfe_valid == valid_expected);
      assert (dfe_phase == phase_expected - valid_expected);
      if (dfe_valid) begin
        assert (dfe_dec == dec_expected);
        assert (dfe_prior == prior_expected);
        assert (dfe_level == level_expected);
        assert (dfe_isi == isi_expected);
      end
    end
  end

  // STATE OF THE DFE
  // The prefix blocks, the prefix and the previous decision match the
  // serial walk, which closes the induction.
  always @* begin
    if (age >= 3'd2) assert (u_dfe.u_prefix.node[2*8*LANES+:8*LANES] == blocks_second);
    if (age >= 3'd3) assert (u_dfe.prefix == table_serial);
    if (!first && rst_n) begin
      assert (u_dfe.last_q == last_q);
    end
  end
`endif

endmodule
