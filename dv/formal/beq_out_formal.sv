module beq_out_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       mode_request,
    input wire       word_valid,
    input wire [5:0] stale  // MLSD output while its path was not clocked
);

  `include "beq_defs.vh"

  localparam integer LANES = 8;
  localparam integer DEC_W = 2 * LANES;
  localparam integer LINE = BEQ_LAT_GAP;  // DFE port to MLSD output, in edges
  localparam integer LEAD = BEQ_LAT_DFE - BEQ_LAT_FFE;  // MLSD edges up to the DFE port
  localparam integer SETTLE = BEQ_LAT_DFE - 1;  // first DFE port valid after reset
  localparam integer ID_W = 6;  // words in flight are fewer than 2^ID_W

  // Word numbers start at 0 with the DFE port, and the line holds the
  // numbers before it.
  function automatic [LINE*ID_W-1:0] line_start();
    for (int position = 0; position < LINE; position++) begin
      line_start[position*ID_W+:ID_W] = ID_W'(-1 - position);
    end
  endfunction

  localparam [LINE*ID_W-1:0] LINE_START = line_start();

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // The data port register has no reset, so its power-up value is no word.
  reg loaded_q = 1'b0;

  always @(posedge clk) loaded_q <= 1'b1;

  // WORDS AT THE DFE PORT
  // Word layout: [15] genuine, [14] valid, [5:0] word number. Only genuine
  // words come from a path that carried them.
  reg [ID_W-1:0] number_q = {ID_W{1'b0}};
  reg            dfe_valid_q;
  reg [     3:0] settle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid_q <= 1'b0;
      settle_q    <= 4'd0;
    end else begin
      dfe_valid_q <= word_valid && settle_q == SETTLE[3:0];
      if (settle_q != SETTLE[3:0]) settle_q <= settle_q + 4'd1;
    end
  end

  always @(posedge clk) number_q <= number_q + 1'b1;

  wire [DEC_W-1:0] dfe_dec = {1'b1, dfe_valid_q, {(DEC_W - ID_W - 2) {1'b0}}, number_q};

  // MLSD PATH
  // A word reaches the MLSD output LINE edges after the DFE port. It is
  // genuine only if the gated MLSD clock ran at every edge from its first
  // MLSD stage, LEAD - 1 edges before the DFE port, to its output register.
  // Each word also carries whether the data port has taken it with its
  // valid, and a reset abandons the words in flight.
  wire                mlsd_enable;
  reg  [      LEAD-1:0] clocked_q;
  reg  [      LINE-1:0] genuine_q;
  reg  [      LINE-1:0] valid_q;
  reg  [      LINE-1:0] taken_q;
  reg  [LINE*ID_W-1:0] line_q = LINE_START;
  reg                   exit_genuine_q;
  reg                   exit_valid_q;
  reg                   exit_taken_q;
  reg  [      ID_W-1:0] exit_q = -LINE - 1;

  wire [DEC_W-1:0] pcs_dec;
  wire             pcs_valid;
  wire             out_genuine = loaded_q && pcs_dec[DEC_W-1];
  wire [ID_W-1:0]  out_number = pcs_dec[ID_W-1:0];
  wire             out_dfe = pcs_valid && out_genuine && out_number == line_q[0+:ID_W];
  wire             out_mlsd = pcs_valid && out_genuine && out_number == exit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clocked_q      <= {LEAD{1'b0}};
      genuine_q      <= {LINE{1'b0}};
      valid_q        <= {LINE{1'b0}};
      taken_q        <= {LINE{1'b0}};
      exit_genuine_q <= 1'b0;
      exit_valid_q   <= 1'b0;
      exit_taken_q   <= 1'b0;
    end else begin
      clocked_q      <= {clocked_q[LEAD-2:0], mlsd_enable};
      genuine_q      <= {genuine_q[LINE-2:0], &clocked_q} & {LINE{mlsd_enable}};
      valid_q        <= {valid_q[LINE-2:0], dfe_valid_q};
      taken_q        <= {taken_q[LINE-2:1], taken_q[0] | out_dfe, 1'b0};
      exit_genuine_q <= genuine_q[LINE-1];
      exit_valid_q   <= valid_q[LINE-1];
      exit_taken_q   <= taken_q[LINE-1];
    end
  end

  always @(posedge clk) begin
    line_q <= {line_q[0+:(LINE-1)*ID_W], number_q};
    exit_q <= line_q[(LINE-1)*ID_W+:ID_W];
  end

  wire [ID_W-1:0] mlsd_number = line_q[(LINE-1)*ID_W+:ID_W];
  wire [DEC_W-1:0] mlsd_dec = {genuine_q[LINE-1], valid_q[LINE-1], {(DEC_W - ID_W - 2) {1'b0}},
      genuine_q[LINE-1] ? mlsd_number : stale};

  // OUTPUT SELECT
  wire switch_busy;
  wire drop_word;

  beq_out #(
      .LANES(LANES),
      .MLSD (1)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .mode_request(mode_request),
      .dfe_dec     (dfe_dec),
      .dfe_valid   (dfe_valid_q),
      .mlsd_dec    (mlsd_dec),
      .pcs_dec     (pcs_dec),
      .pcs_valid   (pcs_valid),
      .pcs_mlsd    (),
      .mlsd_enable (mlsd_enable),
      .mode_in_use (),
      .switch_busy (switch_busy),
      .drop_word   (drop_word)
  );

  // DROPS
  // A drop pulse counts the MLSD word of its edge, which is the word that
  // has just left the line. It is seen one edge late to line up with the
  // data port.
  reg drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_q <= 1'b0;
    else drop_q <= drop_word;
  end

  // PROPERTIES
  // A word on the data port with its valid is a valid word that has just
  // passed the DFE port or just left the MLSD line. Every valid word leaves
  // the line taken once by the DFE path, or taken by the MLSD path, or
  // dropped and counted, and never two of these.
  always @* begin
    if (!first && rst_n) begin
      if (pcs_valid) begin
        assert (out_genuine && pcs_dec[DEC_W-2]);
        assert (out_dfe || out_mlsd);
      end
      if (drop_q) assert (exit_valid_q);
      if (exit_valid_q) assert (exit_taken_q + out_mlsd + drop_q == 2'd1);
    end
  end

  // WORD NUMBERS IN FLIGHT
  // Consecutive numbers along the line, so the data port word names
  // exactly one word. This closes the induction.
  genvar position;
  generate
    for (position = 0; position < LINE; position = position + 1) begin : g_number
      always @* if (!first) assert (line_q[position*ID_W+:ID_W] == ID_W'(number_q - 1 - position));
    end
  endgenerate

  always @* if (!first) assert (exit_q == ID_W'(number_q - 1 - LINE));

  // Outside a switch in MLSD mode the MLSD clock has run long enough for
  // every valid word in flight.
  wire mlsd_steady = u_out.g_switch.mode_q && !u_out.g_switch.busy_q;

  always @* begin
    if (!first && rst_n && mlsd_steady) begin
      assert ((valid_q & ~genuine_q) == 0);
      assert (!exit_valid_q || exit_genuine_q);
      if (settle_q == SETTLE[3:0]) assert (&clocked_q);
    end
  end

endmodule
