// Data port source select and the mode switch between the DFE and MLSD paths.
module beq_out #(
    parameter LANES = 112,
    parameter MLSD  = 1
) (
    clk,
    rst_n,
    mode_request,
    dfe_dec,
    dfe_valid,
    mlsd_dec,
    pcs_dec,
    pcs_valid,
    pcs_mlsd,
    mlsd_enable,
    mode_in_use,
    switch_busy,
    drop_word
);

  // Not every shared constant is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "beq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEC_W = BEQ_DEC_W * LANES;

  input wire clk;
  input wire rst_n;
  input wire mode_request;
  input wire [DEC_W-1:0] dfe_dec;
  input wire dfe_valid;
  input wire [DEC_W-1:0] mlsd_dec;
  output wire [DEC_W-1:0] pcs_dec;
  output wire pcs_valid;
  output wire pcs_mlsd;
  output wire mlsd_enable;
  output wire mode_in_use;
  output wire switch_busy;
  output wire drop_word;

  reg [DEC_W-1:0] pcs_dec_q;
  reg             pcs_valid_q;

  generate
    if (MLSD != 0) begin : g_switch

      // SWITCH TIMING
      // The phase counts the edges since the start edge. A switch to the MLSD
      // keeps the DFE path for FILL edges, then holds the valid low for the
      // latency difference. A switch to the DFE drops the words of the
      // latency difference instead.
      localparam integer PHASE_W = 6;
      localparam integer TO_MLSD_EDGES = BEQ_SWITCH_FILL + BEQ_LAT_GAP;
      localparam integer TO_DFE_EDGES = BEQ_LAT_GAP;
      localparam [PHASE_W-1:0] FILL = BEQ_SWITCH_FILL[PHASE_W-1:0];
      localparam [PHASE_W-1:0] TO_MLSD_LAST = TO_MLSD_EDGES[PHASE_W-1:0] - 1'b1;
      localparam [PHASE_W-1:0] TO_DFE_LAST = TO_DFE_EDGES[PHASE_W-1:0] - 1'b1;
      localparam [0:0] MODE_RESET = BEQ_MODE_MLSD;

      reg                mode_q;
      reg                busy_q;
      reg  [PHASE_W-1:0] phase_q;
      wire [PHASE_W-1:0] phase_last;
      wire               continuing;
      wire               start;
      wire               filling;
      wire               blank;
      wire               use_dfe;

      assign phase_last = (mode_q == BEQ_MODE_MLSD) ? TO_MLSD_LAST : TO_DFE_LAST;
      assign continuing = busy_q & (phase_q <= phase_last);
      assign start = (mode_request != mode_q) & ~continuing;
      assign filling = continuing & (mode_q == BEQ_MODE_MLSD) & (phase_q < FILL);
      assign blank = continuing & (mode_q == BEQ_MODE_MLSD) & (phase_q >= FILL);
      assign use_dfe = start | (mode_q == BEQ_MODE_DFE) | filling;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mode_q  <= MODE_RESET;
          busy_q  <= 1'b0;
          phase_q <= {PHASE_W{1'b0}};
        end else if (start) begin
          mode_q  <= mode_request;
          busy_q  <= 1'b1;
          phase_q <= {{(PHASE_W - 1) {1'b0}}, 1'b1};
        end else if (continuing) begin
          phase_q <= phase_q + 1'b1;
        end else begin
          busy_q  <= 1'b0;
          phase_q <= {PHASE_W{1'b0}};
        end
      end

      // MLSD PATH VALID
      // The DFE valid is delayed here by the latency difference, because the
      // MLSD's own clock is gated.
      reg  [BEQ_LAT_GAP-1:0] valid_delay_q;
      wire                   mlsd_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_delay_q <= {BEQ_LAT_GAP{1'b0}};
        end else begin
          valid_delay_q <= {valid_delay_q[BEQ_LAT_GAP-2:0], dfe_valid};
        end
      end

      assign mlsd_valid = valid_delay_q[BEQ_LAT_GAP-1];

      // DATA PORT
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pcs_valid_q <= 1'b0;
        end else if (use_dfe) begin
          pcs_valid_q <= dfe_valid;
        end else begin
          pcs_valid_q <= mlsd_valid & ~blank;
        end
      end

      reg pcs_mlsd_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pcs_mlsd_q <= 1'b0;
        end else begin
          pcs_mlsd_q <= ~use_dfe;
        end
      end

      always @(posedge clk) begin
        pcs_dec_q <= use_dfe ? dfe_dec : mlsd_dec;
      end

      // DROPPED WORDS
      // A drop is seen by the counter at the edge it happens, so this pulse
      // comes from the start decision and is not registered.
      assign drop_word = mlsd_valid & ((start & (mode_request == BEQ_MODE_DFE)) |
          (continuing & (mode_q == BEQ_MODE_DFE)));

      assign pcs_mlsd = pcs_mlsd_q;
      assign mlsd_enable = mode_q;
      assign mode_in_use = mode_q;
      assign switch_busy = busy_q;

    end else begin : g_dfe_only

      // The MLSD inputs are tied off at the top in this build.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_mlsd;
      assign unused_mlsd = mode_request | (|mlsd_dec);
      /* verilator lint_on UNUSEDSIGNAL */

      // DATA PORT
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pcs_valid_q <= 1'b0;
        end else begin
          pcs_valid_q <= dfe_valid;
        end
      end

      always @(posedge clk) begin
        pcs_dec_q <= dfe_dec;
      end

      assign pcs_mlsd    = 1'b0;
      assign drop_word   = 1'b0;
      assign mlsd_enable = 1'b0;
      assign mode_in_use = BEQ_MODE_DFE;
      assign switch_busy = 1'b0;

    end
  endgenerate

  assign pcs_dec   = pcs_dec_q;
  assign pcs_valid = pcs_valid_q;

endmodule
