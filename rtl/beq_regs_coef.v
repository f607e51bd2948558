// Coefficient and limit shadows, limits in force, adaptation mask and limit flags.
module beq_regs_coef #(
    parameter integer NTAPS = 8,
    parameter integer NCOEF = NTAPS + 2
) (
    clk,
    rst_n,
    complete,
    write,
    pwdata,
    tap_hot,
    level_hot,
    h1_hot,
    mask_hot,
    flags_hot,
    limit_hot,
    commit,
    coef_reset,
    coef,
    clamp,
    written,
    mask,
    limit_lower,
    limit_upper,
    next_lower,
    next_upper,
    load,
    load_value,
    read_data
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  `include "beq_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = BEQ_APB_DATA_W;
  localparam integer COEFS_W = BEQ_COEF_W * NCOEF;

  input wire clk;
  input wire rst_n;

  // APB access, decoded in beq_regs from flops
  input wire complete;  // the access phase of a pending transfer
  input wire write;  // the same for a write that is not refused
  input wire [DATA_W-1:0] pwdata;
  input wire [BEQ_MAX_TAPS-1:0] tap_hot;  // TAP0 to TAP10 words
  input wire level_hot;
  input wire h1_hot;
  input wire mask_hot;
  input wire flags_hot;
  input wire [BEQ_COEFS-1:0] limit_hot;  // LIMIT0 to LIMIT12 words
  input wire commit;  // a COMMIT write with GO in this transfer, something written
  input wire coef_reset;  // a COMMIT write with RESET in this transfer

  // adaptation; h1 is read from the low bits of its slot
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [COEFS_W-1:0] coef;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NCOEF-1:0] clamp;
  output wire written;  // a coefficient or limit written since the last commit
  output wire [NCOEF-1:0] mask;
  output wire [COEFS_W-1:0] limit_lower;  // limits in force
  output wire [COEFS_W-1:0] limit_upper;
  output wire [COEFS_W-1:0] next_lower;  // limits in force after a commit now
  output wire [COEFS_W-1:0] next_upper;
  output wire [NCOEF-1:0] load;
  output wire [COEFS_W-1:0] load_value;

  // read data of the words above, zero for any other word
  output reg [DATA_W-1:0] read_data;

  localparam integer MAIN_TAP = BEQ_FFE_PRE;
  localparam integer LEVEL = NTAPS;
  localparam integer H1 = NTAPS + 1;

  // Words of taps that the build does not have read 0 and take no write.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEQ_MAX_TAPS-1:0] unused_tap_hot = tap_hot;
  wire [   BEQ_COEFS-1:0] unused_limit_hot = limit_hot;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DATA_W*NCOEF-1:0] read_parts;
  wire [       NCOEF-1:0] written_each;
  wire                    set_edge = complete & (commit | coef_reset);

  // PER COEFFICIENT
  // RTL index c holds the taps first, then L and h1. Register bits and words
  // use index c for the taps, BEQ_COEF_L for L and BEQ_COEF_H1 for h1. Each
  // coefficient keeps its own width and sits sign-extended (h1) in its slot
  // of BEQ_COEF_W bits.
  genvar c;
  generate
    for (c = 0; c < NCOEF; c = c + 1) begin : g_coef
      localparam integer BIT = (c == LEVEL) ? BEQ_COEF_L : (c == H1) ? BEQ_COEF_H1 : c;
      localparam integer WIDTH = (c == LEVEL) ? BEQ_LEVEL_W : (c == H1) ? BEQ_H1_W : BEQ_COEF_W;
      localparam SIGNED = (c != LEVEL);
      localparam [BEQ_COEF_W-1:0] RESET_SLOT = (c == MAIN_TAP) ? BEQ_MAIN_RESET :
          (c == LEVEL) ? BEQ_LEVEL_RESET :
          (c == H1) ? {{(BEQ_COEF_W - BEQ_H1_W) {BEQ_H1_RESET[BEQ_H1_W-1]}}, BEQ_H1_RESET} :
          {BEQ_COEF_W{1'b0}};
      localparam [WIDTH-1:0] RESET_VALUE = RESET_SLOT[WIDTH-1:0];
      localparam [DATA_W-1:0] LIMIT_RESET = (c == LEVEL) ? BEQ_LIMIT_LEVEL_RESET :
          (c == H1) ? BEQ_LIMIT_H1_RESET : BEQ_LIMIT_TAP_RESET;

      wire              coef_hot = (c == LEVEL) ? level_hot : (c == H1) ? h1_hot : tap_hot[BIT];
      wire [ WIDTH-1:0] active = coef[c*BEQ_COEF_W+:WIDTH];
      wire [DATA_W-1:0] active_word = {{(DATA_W - WIDTH) {SIGNED && active[WIDTH-1]}}, active};

      // SHADOW AND WRITTEN FLAG
      // A coefficient reset loads the reset value everywhere and wins over a
      // commit in the same write. The load value is selected by flops alone,
      // because it matters only while the load is high.
      reg  [ WIDTH-1:0] shadow_q;
      reg               written_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q  <= RESET_VALUE;
          written_q <= 1'b0;
        end else if (complete && coef_reset) begin
          shadow_q  <= RESET_VALUE;
          written_q <= 1'b0;
        end else if (write && coef_hot) begin
          shadow_q  <= pwdata[WIDTH-1:0];
          written_q <= 1'b1;
        end else if (complete && commit) begin
          written_q <= 1'b0;
        end
      end

      wire [WIDTH-1:0] load_field = coef_reset ? RESET_VALUE : shadow_q;

      assign load[c] = complete & (coef_reset | (commit & written_q));
      assign load_value[c*BEQ_COEF_W+:BEQ_COEF_W] = {
        {(BEQ_COEF_W - WIDTH) {SIGNED && load_field[WIDTH-1]}}, load_field
      };

      // MASK, LIMITS AND LIMIT FLAG
      // Only software sets the main tap, so it has none of them. A write of 1
      // clears a flag, and a clamp at the same edge wins.
      if (c == MAIN_TAP) begin : g_main
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_clamp = clamp[c];  // the main tap is never updated
        /* verilator lint_on UNUSEDSIGNAL */

        assign written_each[c] = written_q;
        assign mask[c] = 1'b0;
        assign limit_lower[c*BEQ_COEF_W+:BEQ_COEF_W] = {BEQ_COEF_W{1'b0}};
        assign limit_upper[c*BEQ_COEF_W+:BEQ_COEF_W] = {BEQ_COEF_W{1'b0}};
        assign next_lower[c*BEQ_COEF_W+:BEQ_COEF_W] = {BEQ_COEF_W{1'b0}};
        assign next_upper[c*BEQ_COEF_W+:BEQ_COEF_W] = {BEQ_COEF_W{1'b0}};
        assign read_parts[c*DATA_W+:DATA_W] = {DATA_W{coef_hot}} & active_word;
      end else begin : g_adapted
        localparam [WIDTH-1:0] LOWER_RESET = LIMIT_RESET[BEQ_LIMIT_LOWER_LSB+:WIDTH];
        localparam [WIDTH-1:0] UPPER_RESET = LIMIT_RESET[BEQ_LIMIT_UPPER_LSB+:WIDTH];

        reg             mask_q;
        reg             flag_q;
        reg [WIDTH-1:0] lower_shadow_q;
        reg [WIDTH-1:0] upper_shadow_q;
        reg             limit_written_q;
        reg [WIDTH-1:0] lower_q;
        reg [WIDTH-1:0] upper_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            mask_q <= 1'b0;
            flag_q <= 1'b0;
          end else begin
            flag_q <= clamp[c] | (flag_q & ~(write & flags_hot & pwdata[BIT]));
            if (write && mask_hot) begin
              mask_q <= pwdata[BIT];
            end
          end
        end

        // LIMIT SHADOW AND LIMITS IN FORCE
        // A written limit loads at the next commit or coefficient reset.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lower_shadow_q  <= LOWER_RESET;
            upper_shadow_q  <= UPPER_RESET;
            limit_written_q <= 1'b0;
            lower_q         <= LOWER_RESET;
            upper_q         <= UPPER_RESET;
          end else if (set_edge) begin
            limit_written_q <= 1'b0;
            if (limit_written_q) begin
              lower_q <= lower_shadow_q;
              upper_q <= upper_shadow_q;
            end
          end else if (write && limit_hot[BIT]) begin
            lower_shadow_q  <= pwdata[BEQ_LIMIT_LOWER_LSB+:WIDTH];
            upper_shadow_q  <= pwdata[BEQ_LIMIT_UPPER_LSB+:WIDTH];
            limit_written_q <= 1'b1;
          end
        end

        // A shadow that is not written equals the limit in force, so the
        // shadow is the limit after a commit.
        wire [WIDTH-1:0] lower_next = lower_shadow_q;
        wire [WIDTH-1:0] upper_next = upper_shadow_q;

        assign written_each[c] = written_q | limit_written_q;
        assign mask[c] = mask_q;
        assign limit_lower[c*BEQ_COEF_W+:BEQ_COEF_W] = {{(BEQ_COEF_W - WIDTH) {SIGNED && lower_q[WIDTH-1]}}, lower_q};
        assign limit_upper[c*BEQ_COEF_W+:BEQ_COEF_W] = {{(BEQ_COEF_W - WIDTH) {SIGNED && upper_q[WIDTH-1]}}, upper_q};
        assign next_lower[c*BEQ_COEF_W+:BEQ_COEF_W] = {
          {(BEQ_COEF_W - WIDTH) {SIGNED && lower_next[WIDTH-1]}}, lower_next
        };
        assign next_upper[c*BEQ_COEF_W+:BEQ_COEF_W] = {
          {(BEQ_COEF_W - WIDTH) {SIGNED && upper_next[WIDTH-1]}}, upper_next
        };

        wire [DATA_W-1:0] limit_word = ({{(DATA_W - WIDTH) {1'b0}}, lower_q} << BEQ_LIMIT_LOWER_LSB) |
            ({{(DATA_W - WIDTH) {1'b0}}, upper_q} << BEQ_LIMIT_UPPER_LSB);

        assign read_parts[c*DATA_W+:DATA_W] =
            ({DATA_W{coef_hot}} & active_word) |
            ({DATA_W{flags_hot}} & ({{(DATA_W - 1) {1'b0}}, flag_q} << BIT)) |
            ({DATA_W{mask_hot}} & ({{(DATA_W - 1) {1'b0}}, mask_q} << BIT)) |
            ({DATA_W{limit_hot[BIT]}} & limit_word);
      end
    end
  endgenerate

  assign written = |written_each;

  // READ DATA
  integer part;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    for (part = 0; part < NCOEF; part = part + 1) begin
      read_data = read_data | read_parts[part*DATA_W+:DATA_W];
    end
  end

endmodule
