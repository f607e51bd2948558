// APB3 registers, coefficient shadow and active sets, and the drop counter.
module beq_regs #(
    parameter LANES    = 112,
    parameter MLSD     = 1,
    parameter FFE_POST = 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // APB3
    input  wire                      psel,
    input  wire                      penable,
    input  wire                      pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              11:0] paddr,         // byte address, bits [1:0] ignored
    input  wire [              31:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] prdata,
    output wire                      pready,
    output wire                      pslverr,
    // active coefficient set and control
    output wire [8*(FFE_POST+3)-1:0] coef_taps,
    output wire [               7:0] coef_level,
    output wire [               7:0] coef_h1,
    output wire                      thr_enable,
    output wire                      mode_request,
    // output select status
    input  wire                      mode_in_use,
    input  wire                      switch_busy,
    input  wire                      drop_word
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  `include "beq_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NTAPS = FFE_POST + BEQ_FFE_PRE + 1;
  localparam integer TAP_MAIN = BEQ_FFE_PRE;
  localparam integer WORD_ADDR_W = BEQ_APB_ADDR_W - 2;
  localparam integer MAP_WORDS = 32;  // offsets 0x000 to 0x07C
  localparam integer MAP_SEL_W = 5;
  localparam integer COUNT_W = BEQ_APB_DATA_W;

  // WORD ADDRESSES
  localparam [MAP_SEL_W-1:0] A_ID = BEQ_REG_ID[6:2];
  localparam [MAP_SEL_W-1:0] A_BUILD = BEQ_REG_BUILD[6:2];
  localparam [MAP_SEL_W-1:0] A_CTRL = BEQ_REG_CTRL[6:2];
  localparam [MAP_SEL_W-1:0] A_MODE = BEQ_REG_MODE[6:2];
  localparam [MAP_SEL_W-1:0] A_STATUS = BEQ_REG_STATUS[6:2];
  localparam [MAP_SEL_W-1:0] A_DROP_COUNT = BEQ_REG_DROP_COUNT[6:2];
  localparam [MAP_SEL_W-1:0] A_COMMIT = BEQ_REG_COMMIT[6:2];
  localparam [MAP_SEL_W-1:0] A_TAP0 = BEQ_REG_TAP0[6:2];
  localparam [MAP_SEL_W-1:0] A_LEVEL = BEQ_REG_LEVEL[6:2];
  localparam [MAP_SEL_W-1:0] A_H1 = BEQ_REG_H1[6:2];

  // BUILD REPORT AND RESET VALUES
  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [3:0] BUILD_POST = FFE_POST[3:0];
  localparam [0:0] BUILD_MLSD = (MLSD != 0);
  localparam [3:0] BUILD_TAPS = NTAPS[3:0];
  localparam [31:0] BUILD_VALUE = {12'd0, BUILD_TAPS, 3'd0, BUILD_MLSD, BUILD_POST, BUILD_LANES};
  localparam [0:0] MODE_RESET = (MLSD != 0) ? BEQ_MODE_MLSD : BEQ_MODE_DFE;

  localparam [MAP_WORDS-1:0] ONE = {{(MAP_WORDS - 1) {1'b0}}, 1'b1};
  localparam [MAP_WORDS-1:0] TAP_WORDS = {
    {(MAP_WORDS - BEQ_MAX_TAPS) {1'b0}}, {BEQ_MAX_TAPS{1'b1}}
  };
  localparam [MAP_WORDS-1:0] MAPPED_WORDS = (ONE << A_ID) | (ONE << A_BUILD) | (ONE << A_CTRL) |
      (ONE << A_MODE) | (ONE << A_STATUS) | (ONE << A_DROP_COUNT) | (ONE << A_COMMIT) |
      (TAP_WORDS << A_TAP0) | (ONE << A_LEVEL) | (ONE << A_H1);
  localparam [MAP_WORDS-1:0] READ_ONLY_WORDS = (ONE << A_ID) | (ONE << A_BUILD) | (ONE << A_STATUS);

  // APB ACCESS
  // PREADY is the synchronized reset, so it is low from the reset edge on and
  // high from the first cycle the logic runs.
  wire access;
  wire write;

  assign pready = rst_n;
  assign access = psel & penable & pready;
  assign write  = access & pwrite;

  // ADDRESS REGISTER
  // The decode is taken at every edge of a transfer that does not complete
  // there, so PRDATA, PSLVERR and the write enables start from flops. These
  // flops have no reset so that a transfer held across a reset still
  // completes in the first cycle out of it.
  reg [MAP_WORDS-1:0] word_hot_q;

  always @(posedge clk) begin
    if (psel && !(penable && pready)) begin
      word_hot_q <= (paddr[BEQ_APB_ADDR_W-1:MAP_SEL_W+2] == {(WORD_ADDR_W - MAP_SEL_W) {1'b0}}) ?
          (ONE << paddr[MAP_SEL_W+1:2]) : {MAP_WORDS{1'b0}};
    end
  end

  // ERRORS
  wire mapped;
  wire read_only;
  wire refused;
  wire error;
  wire write_ok;

  assign mapped = |(word_hot_q & MAPPED_WORDS);
  assign read_only = |(word_hot_q & READ_ONLY_WORDS);
  assign refused = (MLSD == 0) & word_hot_q[A_MODE] & pwdata[0];
  assign error = ~mapped | (pwrite & (read_only | refused));
  assign write_ok = write & ~error;

  // WRITE STROBES
  wire write_ctrl;
  wire write_mode;
  wire write_drop;
  wire write_commit;
  wire write_level;
  wire write_h1;

  assign write_ctrl = write_ok & word_hot_q[A_CTRL];
  assign write_mode = write_ok & word_hot_q[A_MODE];
  assign write_drop = write_ok & word_hot_q[A_DROP_COUNT];
  assign write_commit = write_ok & word_hot_q[A_COMMIT] & pwdata[0];
  assign write_level = write_ok & word_hot_q[A_LEVEL];
  assign write_h1 = write_ok & word_hot_q[A_H1];

  // CONTROL AND MODE
  reg thr_enable_q;
  reg mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_enable_q <= 1'b1;
      mode_q       <= MODE_RESET;
    end else begin
      if (write_ctrl) begin
        thr_enable_q <= pwdata[BEQ_CTRL_THR_EN];
      end
      if (write_mode) begin
        mode_q <= pwdata[0];
      end
    end
  end

  // DROP COUNTER
  // A write clears the count, and a word dropped at the same edge is counted
  // after the clear.
  reg  [COUNT_W-1:0] drop_count_q;
  wire               drop_count_full;

  assign drop_count_full = &drop_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= {COUNT_W{1'b0}};
    end else if (write_drop) begin
      drop_count_q <= {{(COUNT_W - 1) {1'b0}}, drop_word};
    end else if (drop_word && !drop_count_full) begin
      drop_count_q <= drop_count_q + 1'b1;
    end
  end

  // FFE TAPS
  // Each tap has a shadow, a written flag and an active value. The commit
  // loads the written shadows together and clears every flag.
  wire [NTAPS-1:0] tap_hot;

  assign tap_hot = word_hot_q[A_TAP0+:NTAPS];

  genvar tap;
  generate
    for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
      localparam [BEQ_COEF_W-1:0] TAP_RESET = (tap == TAP_MAIN) ? BEQ_MAIN_RESET : {BEQ_COEF_W{1'b0}};

      reg  [BEQ_COEF_W-1:0] shadow_q;
      reg  [BEQ_COEF_W-1:0] active_q;
      reg                   written_q;
      wire                  write_tap;

      assign write_tap = write_ok & tap_hot[tap];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q  <= TAP_RESET;
          active_q  <= TAP_RESET;
          written_q <= 1'b0;
        end else begin
          if (write_tap) begin
            shadow_q  <= pwdata[BEQ_COEF_W-1:0];
            written_q <= 1'b1;
          end else if (write_commit) begin
            written_q <= 1'b0;
          end
          if (write_commit && written_q) begin
            active_q <= shadow_q;
          end
        end
      end

      assign coef_taps[tap*BEQ_COEF_W+:BEQ_COEF_W] = active_q;
    end
  endgenerate

  // LEVEL AND H1
  reg [BEQ_LEVEL_W-1:0] level_shadow_q;
  reg [BEQ_LEVEL_W-1:0] level_active_q;
  reg                   level_written_q;
  reg [   BEQ_H1_W-1:0] h1_shadow_q;
  reg [   BEQ_H1_W-1:0] h1_active_q;
  reg                   h1_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_shadow_q  <= BEQ_LEVEL_RESET;
      level_active_q  <= BEQ_LEVEL_RESET;
      level_written_q <= 1'b0;
    end else begin
      if (write_level) begin
        level_shadow_q  <= pwdata[BEQ_LEVEL_W-1:0];
        level_written_q <= 1'b1;
      end else if (write_commit) begin
        level_written_q <= 1'b0;
      end
      if (write_commit && level_written_q) begin
        level_active_q <= level_shadow_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_shadow_q  <= BEQ_H1_RESET;
      h1_active_q  <= BEQ_H1_RESET;
      h1_written_q <= 1'b0;
    end else begin
      if (write_h1) begin
        h1_shadow_q  <= pwdata[BEQ_H1_W-1:0];
        h1_written_q <= 1'b1;
      end else if (write_commit) begin
        h1_written_q <= 1'b0;
      end
      if (write_commit && h1_written_q) begin
        h1_active_q <= h1_shadow_q;
      end
    end
  end

  // READ MUX
  // Tap words past the build's taps stay mapped and read 0.
  reg     [BEQ_APB_DATA_W-1:0] read_data;
  integer                      read_tap;

  always @(*) begin
    read_data = {BEQ_APB_DATA_W{1'b0}};
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_ID]}} & BEQ_ID_VALUE);
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_BUILD]}} & BUILD_VALUE);
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_CTRL]}} & {31'd0, thr_enable_q});
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_MODE]}} & {31'd0, mode_q});
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_STATUS]}} & {30'd0, switch_busy, mode_in_use});
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_DROP_COUNT]}} & drop_count_q);
    for (read_tap = 0; read_tap < NTAPS; read_tap = read_tap + 1) begin
      read_data = read_data | ({BEQ_APB_DATA_W{tap_hot[read_tap]}} &
          {{(BEQ_APB_DATA_W - BEQ_COEF_W) {coef_taps[read_tap*BEQ_COEF_W+BEQ_COEF_W-1]}},
           coef_taps[read_tap*BEQ_COEF_W+:BEQ_COEF_W]});
    end
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_LEVEL]}} &
        {{(BEQ_APB_DATA_W - BEQ_LEVEL_W) {1'b0}}, level_active_q});
    read_data = read_data | ({BEQ_APB_DATA_W{word_hot_q[A_H1]}} &
        {{(BEQ_APB_DATA_W - BEQ_H1_W) {h1_active_q[BEQ_H1_W-1]}}, h1_active_q});
  end

  assign prdata = access ? read_data : {BEQ_APB_DATA_W{1'b0}};
  assign pslverr = access & error;

  // OUTPUTS
  assign coef_level = level_active_q;
  assign coef_h1 = h1_active_q;
  assign thr_enable = thr_enable_q;
  assign mode_request = mode_q;

endmodule
