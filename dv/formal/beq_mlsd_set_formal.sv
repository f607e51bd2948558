module beq_mlsd_set_formal (
    input wire         clk,
    input wire [143:0] y_data,
    input wire [  9:0] y_level,
    input wire [ 10:0] y_isi,
    input wire [  9:0] other_level,
    input wire [ 10:0] other_isi
);

  `include "beq_defs.vh"

  localparam integer LANES = 16;

  // MARKED WORD
  // The windows of a word read samples of the previous, the same and the
  // next word, and start from zero metrics, so the decisions of word 2 follow
  // from the inputs of edges 1 to 3 alone and stand for every word.
  localparam integer MARK = 2;

  reg  [5:0] edge_count = 6'd0;
  wire       marked = (edge_count == MARK);

  always @(posedge clk) if (edge_count != 6'd63) edge_count <= edge_count + 6'd1;

  // TWO SETS
  wire [BEQ_LEVEL_W-1:0] second_level = marked ? y_level : other_level;
  wire [  BEQ_ISI_W-1:0] second_isi = marked ? y_isi : other_isi;

  wire [BEQ_DEC_W*LANES-1:0] mlsd_dec, second_mlsd_dec;

  beq_mlsd #(
      .LANES(LANES)
  ) u_first (
      .clk     (clk),
      .rst_n   (1'b1),
      .test_en (1'b0),
      .enable  (1'b1),
      .y_data  (y_data),
      .y_level (y_level),
      .y_isi   (y_isi),
      .mlsd_dec(mlsd_dec)
  );

  beq_mlsd #(
      .LANES(LANES)
  ) u_second (
      .clk     (clk),
      .rst_n   (1'b1),
      .test_en (1'b0),
      .enable  (1'b1),
      .y_data  (y_data),
      .y_level (second_level),
      .y_isi   (second_isi),
      .mlsd_dec(second_mlsd_dec)
  );

  // DECISIONS OF THE MARKED WORD
  localparam integer SEEN = BEQ_LAT_MLSD - BEQ_LAT_FFE;

  reg [SEEN-1:0] marked_q = {SEEN{1'b0}};

  always @(posedge clk) marked_q <= {marked_q[SEEN-2:0], marked};

  always @* if (marked_q[SEEN-1]) assert (second_mlsd_dec == mlsd_dec);

endmodule

// The gate is held open here. The MLSD runs on the gated clock alone, so a
// closed gate only removes edges and the proof on open edges covers it.
module blt_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_en,
    output wire gclk
);

  assign gclk = clk;

endmodule
