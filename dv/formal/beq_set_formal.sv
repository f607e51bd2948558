module beq_set_formal (
    input wire         clk,
    input wire         rst_n,
    input wire [111:0] adc_data,
    input wire         adc_valid,
    input wire [ 49:0] taps,
    input wire [  9:0] level,
    input wire [  7:0] h1,
    input wire [ 49:0] other_taps,
    input wire [  9:0] other_level,
    input wire [  7:0] other_h1
);

  `include "beq_defs.vh"

  localparam integer LANES = 16;
  localparam integer FFE_POST = 2;

  // START IN RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // MARKED WORD
  // Every flop of the FFE loads at every edge, so its state after 6 edges
  // follows from the inputs of those edges alone. The word of edge 7 thus
  // stands for every word with every history.
  localparam integer MARK = 7;

  reg  [3:0] edge_count = 4'd0;
  wire       marked = (edge_count == MARK);

  always @(posedge clk) if (edge_count != 4'd15) edge_count <= edge_count + 4'd1;

  // TWO SETS
  // Both copies take the same samples. The second copy takes the first
  // copy's set at the edge of the marked word and any other set at every
  // other edge, so the outputs of the marked word are equal only if they
  // come from the set of its own edge.
  wire [49:0] second_taps = marked ? taps : other_taps;
  wire [ 9:0] second_level = marked ? level : other_level;
  wire [ 7:0] second_h1 = marked ? h1 : other_h1;

  wire [LANES*BEQ_Y_W-1:0] y_data, second_y_data;
  wire                     y_valid, second_y_valid;
  wire [  BEQ_LEVEL_W-1:0] y_level, second_y_level;
  wire [    BEQ_ISI_W-1:0] y_isi, second_y_isi;

  beq_ffe #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) u_first (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_data  (adc_data),
      .adc_valid (adc_valid),
      .coef_taps (taps),
      .coef_level(level),
      .coef_h1   (h1),
      .y_data    (y_data),
      .y_valid   (y_valid),
      .y_level   (y_level),
      .y_isi     (y_isi)
  );

  beq_ffe #(
      .LANES   (LANES),
      .FFE_POST(FFE_POST)
  ) u_second (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_data  (adc_data),
      .adc_valid (adc_valid),
      .coef_taps (second_taps),
      .coef_level(second_level),
      .coef_h1   (second_h1),
      .y_data    (second_y_data),
      .y_valid   (second_y_valid),
      .y_level   (second_y_level),
      .y_isi     (second_y_isi)
  );

  // OUTPUTS OF THE MARKED WORD
  // Word n is taken at edge n and leaves the FFE at edge n + 5, so its
  // outputs are seen after the sixth edge from the marked input. A reset
  // abandons it.
  localparam integer SEEN = BEQ_LAT_FFE + 1;

  reg [SEEN-1:0] marked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) marked_q <= {SEEN{1'b0}};
    else marked_q <= {marked_q[SEEN-2:0], marked};
  end

  always @* begin
    if (!first && rst_n && marked_q[SEEN-1]) begin
      assert (second_y_data == y_data);
      assert (second_y_valid == y_valid);
      assert (second_y_level == y_level);
      assert (second_y_isi == y_isi);
    end
  end

endmodule
