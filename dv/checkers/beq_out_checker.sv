module beq_out_checker #(
    parameter LANES = 112,
    parameter MLSD  = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [2*LANES-1:0]   dfe_dec,
    input logic                 dfe_valid,
    input logic [2*LANES-1:0]   pcs_dec,
    input logic                 pcs_valid,
    input logic                 pcs_mlsd,
    input logic                 drop_word
);

  `include "beq_defs.vh"

  localparam int LINE = BEQ_LAT_GAP;  // DFE port to MLSD output, in edges

  // WORDS IN FLIGHT
  // Every DFE port word gets a number. A word stays in the line while the
  // MLSD path carries it, and records whether the data port took it from
  // the DFE path. A reset abandons the words in flight.
  logic [LINE-1:0]        valid_line;
  logic [LINE-1:0]        taken_line;
  logic [2*LANES-1:0]     dfe_word;
  logic                   exit_valid;
  logic                   exit_taken;
  logic                   drop_seen;

  wire out_dfe = pcs_valid && !pcs_mlsd;
  wire out_mlsd = pcs_valid && pcs_mlsd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
      taken_line <= '0;
      exit_valid <= 1'b0;
      exit_taken <= 1'b0;
      drop_seen  <= 1'b0;
    end else begin
      valid_line <= {valid_line[LINE-2:0], dfe_valid};
      taken_line <= {taken_line[LINE-2:1], taken_line[0] | out_dfe, 1'b0};
      exit_valid <= valid_line[LINE-1];
      exit_taken <= taken_line[LINE-1];
      drop_seen  <= drop_word;
    end
  end

  always_ff @(posedge clk) dfe_word <= dfe_dec;

  // The first edge after a reset has no word behind the data port.
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // DATA PORT
  // A word out from the DFE path is the DFE port word of the edge before,
  // unchanged and valid. A word out from the MLSD path is the valid word
  // that has just left the line.
  assert property (@(posedge clk) disable iff (!rst_n) settled && out_dfe |-> valid_line[0] && pcs_dec == dfe_word)
  else $error("data port word from the DFE path is not the DFE port word");

  assert property (@(posedge clk) disable iff (!rst_n) settled && out_mlsd |-> exit_valid)
  else $error("data port word from the MLSD path is not a valid word");

  // EVERY VALID WORD ONCE
  // Taken from the DFE path, taken from the MLSD path, or dropped and
  // counted, and never two of these.
  assert property (@(posedge clk) disable iff (!rst_n) drop_seen |-> exit_valid)
  else $error("drop counted without a valid word");

  assert property (@(posedge clk) disable iff (!rst_n)
      settled && exit_valid |-> 32'(exit_taken) + 32'(out_mlsd) + 32'(drop_seen) == 1)
  else $error("valid word repeated or lost at the data port");

  generate
    if (MLSD == 0) begin : g_dfe_only
      assert property (@(posedge clk) disable iff (!rst_n) !pcs_mlsd && !drop_word)
      else $error("MLSD path or drop in a build without the MLSD");
    end
  endgenerate

endmodule
