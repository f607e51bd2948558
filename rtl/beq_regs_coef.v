// Coefficient shadows and loads, adaptation mask, limits and limit flags.
module beq_regs_coef #(
    parameter integer NTAPS = 8,
    parameter integer NCOEF = NTAPS + 2
) (
    input  wire               clk,
    input  wire               rst_n,
    // APB access, decoded in beq_regs
    input  wire               access,
    input  wire               write,
    input  wire [       15:0] pwdata,
    input  wire [       10:0] tap_hot,      // TAP0 to TAP10 words
    input  wire               level_hot,
    input  wire               h1_hot,
    input  wire               mask_hot,
    input  wire               flags_hot,
    input  wire [       12:0] limit_hot,    // LIMIT0 to LIMIT12 words
    input  wire               commit,       // a COMMIT write with GO in this transfer
    input  wire               coef_reset,   // a COMMIT write with RESET in this transfer
    // adaptation
    input  wire [8*NCOEF-1:0] coef,
    input  wire [  NCOEF-1:0] clamp,
    output wire [  NCOEF-1:0] mask,
    output wire [8*NCOEF-1:0] limit_lower,
    output wire [8*NCOEF-1:0] limit_upper,
    output wire [  NCOEF-1:0] load,
    output wire [8*NCOEF-1:0] load_value,
    // read data of the words above, zero for any other word
    output reg  [       31:0] read_data
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  `include "beq_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = BEQ_APB_DATA_W;
  localparam integer LIMIT_W = 2 * BEQ_COEF_W;
  localparam integer MAIN_TAP = BEQ_FFE_PRE;
  localparam integer LEVEL = NTAPS;
  localparam integer H1 = NTAPS + 1;

  // Words of taps that the build does not have read 0 and take no write.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEQ_MAX_TAPS-1:0] unused_tap_hot = tap_hot;
  wire [    BEQ_COEFS-1:0] unused_limit_hot = limit_hot;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DATA_W*NCOEF-1:0] read_parts;

  // PER COEFFICIENT
  // RTL index c holds the taps first, then L and h1. Register bits and words
  // use index c for the taps, BEQ_COEF_L for L and BEQ_COEF_H1 for h1.
  genvar c;
  generate
    for (c = 0; c < NCOEF; c = c + 1) begin : g_coef
      localparam integer BIT = (c == LEVEL) ? BEQ_COEF_L : (c == H1) ? BEQ_COEF_H1 : c;
      localparam [BEQ_COEF_W-1:0] RESET_VALUE = (c == MAIN_TAP) ? BEQ_MAIN_RESET :
          (c == LEVEL) ? BEQ_LEVEL_RESET : (c == H1) ? BEQ_H1_RESET : {BEQ_COEF_W{1'b0}};
      localparam [LIMIT_W-1:0] LIMIT_RESET = (c == LEVEL) ? BEQ_LIMIT_UNSIGNED_RESET :
          BEQ_LIMIT_SIGNED_RESET;
      localparam SIGNED = (c != LEVEL);

      wire                  coef_hot = (c == LEVEL) ? level_hot : (c == H1) ? h1_hot : tap_hot[BIT];
      wire [BEQ_COEF_W-1:0] active = coef[c*BEQ_COEF_W+:BEQ_COEF_W];
      wire [    DATA_W-1:0] active_word = {
        {(DATA_W - BEQ_COEF_W) {SIGNED && active[BEQ_COEF_W-1]}}, active
      };

      // SHADOW AND WRITTEN FLAG
      // A coefficient reset loads the reset value everywhere and wins over a
      // commit in the same write. The load value is selected by flops alone,
      // because it matters only while the load is high.
      reg [BEQ_COEF_W-1:0] shadow_q;
      reg                  written_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q  <= RESET_VALUE;
          written_q <= 1'b0;
        end else if (access && coef_reset) begin
          shadow_q  <= RESET_VALUE;
          written_q <= 1'b0;
        end else if (write && coef_hot) begin
          shadow_q  <= pwdata[BEQ_COEF_W-1:0];
          written_q <= 1'b1;
        end else if (access && commit) begin
          written_q <= 1'b0;
        end
      end

      assign load[c] = access & (coef_reset | (commit & written_q));
      assign load_value[c*BEQ_COEF_W+:BEQ_COEF_W] = coef_reset ? RESET_VALUE : shadow_q;

      // MASK, LIMITS AND LIMIT FLAG
      // Only software sets the main tap, so it has none of them. A write of 1
      // clears a flag, and a clamp at the same edge wins.
      if (c == MAIN_TAP) begin : g_main
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_clamp = clamp[c];  // the main tap is never updated
        /* verilator lint_on UNUSEDSIGNAL */

        assign mask[c] = 1'b0;
        assign limit_lower[c*BEQ_COEF_W+:BEQ_COEF_W] = LIMIT_RESET[BEQ_COEF_W-1:0];
        assign limit_upper[c*BEQ_COEF_W+:BEQ_COEF_W] = LIMIT_RESET[LIMIT_W-1:BEQ_COEF_W];
        assign read_parts[c*DATA_W+:DATA_W] = {DATA_W{coef_hot}} & active_word;
      end else begin : g_adapted
        reg               mask_q;
        reg               flag_q;
        reg [LIMIT_W-1:0] limit_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            mask_q  <= 1'b0;
            flag_q  <= 1'b0;
            limit_q <= LIMIT_RESET;
          end else begin
            flag_q <= clamp[c] | (flag_q & ~(write & flags_hot & pwdata[BIT]));
            if (write && mask_hot) begin
              mask_q <= pwdata[BIT];
            end
            if (write && limit_hot[BIT]) begin
              limit_q <= pwdata[LIMIT_W-1:0];
            end
          end
        end

        assign mask[c] = mask_q;
        assign limit_lower[c*BEQ_COEF_W+:BEQ_COEF_W] = limit_q[BEQ_COEF_W-1:0];
        assign limit_upper[c*BEQ_COEF_W+:BEQ_COEF_W] = limit_q[LIMIT_W-1:BEQ_COEF_W];
        assign read_parts[c*DATA_W+:DATA_W] =
            ({DATA_W{coef_hot}} & active_word) |
            ({DATA_W{flags_hot}} & ({{(DATA_W - 1) {1'b0}}, flag_q} << BIT)) |
            ({DATA_W{mask_hot}} & ({{(DATA_W - 1) {1'b0}}, mask_q} << BIT)) |
            ({DATA_W{limit_hot[BIT]}} & {{(DATA_W - LIMIT_W) {1'b0}}, limit_q});
      end
    end
  endgenerate

  // READ DATA
  integer part;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    for (part = 0; part < NCOEF; part = part + 1) begin
      read_data = read_data | read_parts[part*DATA_W+:DATA_W];
    end
  end

endmodule
