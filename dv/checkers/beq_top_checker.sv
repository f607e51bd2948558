module beq_top_checker #(
    parameter LANES    = 112,
    parameter MLSD     = 1,
    parameter FFE_POST = 5
) (
    input logic                      rx_clk,
    input logic                      rx_rst_n,
    input logic                      beq_rst_sync_n,
    input logic                      dfe_valid,
    input logic                      pcs_valid,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [              11:0] paddr,
    input logic [              31:0] pwdata,
    input logic [              31:0] prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic                      irq,
    input logic [8*(FFE_POST+3)-1:0] beq_reg_coef_taps,
    input logic [               7:0] beq_reg_coef_level,
    input logic [               7:0] beq_reg_coef_h1,
    input logic                      beq_reg_thr_enable,
    input logic                      beq_reg_mode_request,
    input logic                      beq_out_mlsd_enable,
    input logic                      beq_out_mode_in_use,
    input logic                      beq_out_switch_busy,
    input logic                      beq_out_drop_word
);

  `include "beq_defs.vh"
  `include "beq_regs.vh"

  localparam int NTAPS = FFE_POST + BEQ_FFE_PRE + 1;
  localparam int COEFS = NTAPS + 2;  // taps, then L, then h1
  localparam int MLSD_LAG = BEQ_LAT_DATA_MLSD - BEQ_LAT_DFE;

  wire        rst_n = beq_rst_sync_n;
  wire        access = psel && penable && pready;
  wire [11:0] offset = {paddr[11:2], 2'b00};
  wire        write_done = access && pwrite && !pslverr;
  wire        commit_done = write_done && offset == BEQ_REG_COMMIT && pwdata[0];

  wire [BEQ_COEF_W*NTAPS+BEQ_LEVEL_W+BEQ_H1_W-1:0] coef_set = {
    beq_reg_coef_h1, beq_reg_coef_level, beq_reg_coef_taps
  };

  // ADDRESS MAP
  function automatic bit mapped(logic [11:0] address);
    case (address)
      BEQ_REG_ID, BEQ_REG_BUILD, BEQ_REG_CTRL, BEQ_REG_MODE, BEQ_REG_STATUS,
      BEQ_REG_DROP_COUNT, BEQ_REG_COMMIT, BEQ_REG_LEVEL, BEQ_REG_H1:
      return 1;
      default: return address >= BEQ_REG_TAP0 && address < BEQ_REG_TAP0 + 12'(4 * BEQ_MAX_TAPS);
    endcase
  endfunction

  function automatic bit read_only(logic [11:0] address);
    return address == BEQ_REG_ID || address == BEQ_REG_BUILD || address == BEQ_REG_STATUS;
  endfunction

  wire expect_error = !mapped(offset) || (pwrite && read_only(offset)) ||
      (pwrite && MLSD == 0 && offset == BEQ_REG_MODE && pwdata[0]);

  // APB RESPONSE
  assert property (@(posedge rx_clk) !rx_rst_n |-> !pready)
  else $error("beq: PREADY high while rx_rst_n is low");

  assert property (@(posedge rx_clk) !rst_n |-> !pready)
  else $error("beq: PREADY high in reset");

  assert property (@(posedge rx_clk) rst_n |-> pready)
  else $error("beq: PREADY low outside reset");

  assert property (@(posedge rx_clk) !rst_n |-> !(psel && penable && pready))
  else $error("beq: an access completed in reset");

  assert property (@(posedge rx_clk) pslverr |-> access)
  else $error("beq: PSLVERR without an access");

  assert property (@(posedge rx_clk) disable iff (!rst_n) access |-> pslverr == expect_error)
  else $error("beq: PSLVERR %0d for offset 0x%03h, expected %0d", pslverr, offset, expect_error);

  assert property (@(posedge rx_clk) disable iff (!rst_n) access && !pwrite |-> !$isunknown(prdata))
  else $error("beq: unknown PRDATA");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && !mapped(offset) |-> prdata == 32'd0)
  else $error("beq: unmapped offset 0x%03h read 0x%08h", offset, prdata);

  // RESET AND UNKNOWN VALUES
  // From a random start the synchronizer output can begin at 0, and then the
  // simulator clears the valid registers only at the first clock edge, so the
  // check starts one edge into reset.
  int unsigned reset_edges = 0;

  always @(posedge rx_clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  assert property (@(posedge rx_clk) !rst_n && reset_edges > 0 |-> !dfe_valid && !pcs_valid)
  else $error("beq: a valid output high in reset");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr, irq, dfe_valid, pcs_valid}
  ))
  else $error("beq: unknown control output");

  assert property (@(posedge rx_clk) disable iff (!rst_n) !$isunknown(
      {
        coef_set,
        beq_reg_thr_enable,
        beq_reg_mode_request,
        beq_out_mlsd_enable,
        beq_out_mode_in_use,
        beq_out_switch_busy,
        beq_out_drop_word
      }
  ))
  else $error("beq: unknown control state");

  assert property (@(posedge rx_clk) !irq)
  else $error("beq: irq asserted");

  // COEFFICIENT SET
  // Shadow, written flags and active set rebuilt from the APB writes.
  logic [7:0] shadow   [COEFS];
  logic [7:0] active   [COEFS];
  logic       written  [COEFS];
  logic [7:0] reset_set[COEFS];

  always_comb begin
    for (int c = 0; c < COEFS; c++) reset_set[c] = 8'd0;
    reset_set[BEQ_FFE_PRE] = BEQ_MAIN_RESET;
    reset_set[NTAPS]       = BEQ_LEVEL_RESET;
    reset_set[NTAPS+1]     = BEQ_H1_RESET;
  end

  function automatic int coef_index(logic [11:0] address);
    if (address == BEQ_REG_LEVEL) return NTAPS;
    if (address == BEQ_REG_H1) return NTAPS + 1;
    for (int j = 0; j < NTAPS; j++) if (address == BEQ_REG_TAP0 + 12'(4 * j)) return j;
    return -1;
  endfunction

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COEFS; c++) begin
        shadow[c]  <= reset_set[c];
        active[c]  <= reset_set[c];
        written[c] <= 1'b0;
      end
    end else if (write_done && coef_index(offset) >= 0) begin
      shadow[coef_index(offset)]  <= pwdata[7:0];
      written[coef_index(offset)] <= 1'b1;
    end else if (commit_done) begin
      for (int c = 0; c < COEFS; c++) begin
        if (written[c]) active[c] <= shadow[c];
        written[c] <= 1'b0;
      end
    end
  end

  logic [$bits(coef_set)-1:0] expect_set;

  always_comb for (int c = 0; c < COEFS; c++) expect_set[8*c+:8] = active[c];

  assert property (@(posedge rx_clk) disable iff (!rst_n) coef_set == expect_set)
  else $error("beq: active coefficient set 0x%h, expected 0x%h", coef_set, expect_set);

  assert property (@(posedge rx_clk) disable iff (!rst_n) $changed(coef_set) |-> $past(commit_done))
  else $error("beq: coefficient set changed outside a COMMIT access");

  // DROP COUNTER
  logic [31:0] drop_count;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) drop_count <= '0;
    else if (write_done && offset == BEQ_REG_DROP_COUNT) drop_count <= {31'd0, beq_out_drop_word};
    else if (beq_out_drop_word && drop_count != '1) drop_count <= drop_count + 1;
  end

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && offset == BEQ_REG_DROP_COUNT |-> prdata == drop_count)
  else $error("beq: DROP_COUNT read %0d, expected %0d", prdata, drop_count);

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      access && !pwrite && offset == BEQ_REG_STATUS |->
      prdata == {30'd0, beq_out_switch_busy, beq_out_mode_in_use})
  else $error("beq: STATUS read 0x%08h", prdata);

  // MODE SWITCH
  assert property (@(posedge rx_clk) disable iff (!rst_n)
      beq_out_mode_in_use == BEQ_MODE_DFE && !beq_out_switch_busy |-> !beq_out_mlsd_enable)
  else $error("beq: MLSD enabled in DFE mode outside a switch");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      !beq_out_switch_busy && beq_reg_mode_request != beq_out_mode_in_use |=>
      beq_out_switch_busy && beq_out_mode_in_use == $past(beq_reg_mode_request))
  else $error("beq: no switch started at the edge after the request");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      $rose(beq_out_mode_in_use) |-> ##(BEQ_SWITCH_FILL) !pcs_valid [* BEQ_LAT_GAP])
  else $error("beq: data valid high inside the switch to the MLSD");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      beq_out_drop_word |=> beq_out_mode_in_use == BEQ_MODE_DFE && beq_out_switch_busy)
  else $error("beq: word dropped outside a switch to the DFE");

  if (MLSD == 0) begin : g_no_mlsd
    assert property (@(posedge rx_clk) disable iff (!rst_n) !beq_reg_mode_request &&
        !beq_out_mode_in_use && !beq_out_mlsd_enable && !beq_out_switch_busy && !beq_out_drop_word)
    else $error("beq: MLSD mode state in a build without the MLSD");
  end

  // WORD ACCOUNTING
  // After each edge the counts cover the data port, the dropped words and the
  // DFE port up to the previous edge. Every word that passed the DFE port is
  // delivered or dropped within the MLSD latency, never twice, and exactly on
  // time once the mode is steady. The DFE count is delayed in registers that
  // reset with the block, so that a reset in mid-traffic starts the counts
  // afresh.
  logic [31:0] dfe_words;
  logic [31:0] pcs_words;
  logic [31:0] dropped_words;
  logic        drop_seen;
  logic [31:0] dfe_words_delay[MLSD_LAG+1];
  logic        steady_dfe;
  logic        steady_mlsd;

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_words     <= '0;
      pcs_words     <= '0;
      dropped_words <= '0;
      drop_seen     <= 1'b0;
      steady_dfe    <= 1'b0;
      steady_mlsd   <= 1'b0;
      for (int d = 0; d <= MLSD_LAG; d++) dfe_words_delay[d] <= '0;
    end else begin
      dfe_words     <= dfe_words + dfe_valid;
      pcs_words     <= pcs_words + pcs_valid;
      drop_seen     <= beq_out_drop_word;
      dropped_words <= dropped_words + drop_seen;
      steady_dfe    <= beq_out_mode_in_use == BEQ_MODE_DFE && !beq_out_switch_busy;
      steady_mlsd   <= beq_out_mode_in_use == BEQ_MODE_MLSD && !beq_out_switch_busy;
      dfe_words_delay[1] <= dfe_words;
      for (int d = 2; d <= MLSD_LAG; d++) dfe_words_delay[d] <= dfe_words_delay[d-1];
    end
  end

  wire [31:0] out_words = pcs_words + dropped_words;

  assert property (@(posedge rx_clk) disable iff (!rst_n) out_words <= dfe_words_delay[1])
  else $error("beq: data port ahead of the DFE port (repeated word)");

  assert property (@(posedge rx_clk) disable iff (!rst_n) out_words >= dfe_words_delay[MLSD_LAG])
  else $error("beq: a word neither delivered nor dropped (lost word)");

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      steady_dfe |-> out_words == dfe_words_delay[1])
  else $error("beq: DFE mode word count %0d, expected %0d", out_words, dfe_words_delay[1]);

  assert property (@(posedge rx_clk) disable iff (!rst_n)
      steady_mlsd |-> out_words == dfe_words_delay[MLSD_LAG])
  else $error("beq: MLSD mode word count %0d, expected %0d", out_words, dfe_words_delay[MLSD_LAG]);

endmodule
