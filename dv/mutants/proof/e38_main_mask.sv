module e38_main_mask (
    input wire         clk,
    input wire         rst_n,
    input wire         complete,
    input wire         write,
    input wire [ 31:0] pwdata,
    input wire [ 10:0] tap_hot,
    input wire         level_hot,
    input wire         h1_hot,
    input wire         mask_hot,
    input wire         flags_hot,
    input wire [ 12:0] limit_hot,
    input wire         commit,
    input wire         coef_reset,
    input wire [ 99:0] coef,
    input wire [  9:0] clamp
);

  // Default build: five post-cursor taps, so ten coefficients with the main
  // tap at index 2.
  localparam integer NTAPS = 8;
  localparam integer NCOEF = 10;
  localparam integer MAIN = 2;

  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* if (first) assume (!rst_n);

  wire        gold_written, written;
  wire [ 9:0] gold_mask, mask;
  wire [99:0] gold_limit_lower, limit_lower;
  wire [99:0] gold_limit_upper, limit_upper;
  wire [99:0] gold_next_lower, next_lower;
  wire [99:0] gold_next_upper, next_upper;
  wire [ 9:0] gold_load, load;
  wire [99:0] gold_load_value, load_value;
  wire [31:0] gold_read_data, read_data;

  beq_regs_coef_gold #(
      .NTAPS(NTAPS),
      .NCOEF(NCOEF)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .complete      (complete),
      .write         (write),
      .pwdata        (pwdata),
      .tap_hot       (tap_hot),
      .level_hot     (level_hot),
      .h1_hot        (h1_hot),
      .mask_hot      (mask_hot),
      .flags_hot     (flags_hot),
      .limit_hot     (limit_hot),
      .commit        (commit),
      .coef_reset    (coef_reset),
      .coef          (coef),
      .clamp         (clamp),
      .written       (gold_written),
      .mask          (gold_mask),
      .limit_lower   (gold_limit_lower),
      .limit_upper   (gold_limit_upper),
      .next_lower    (gold_next_lower),
      .next_upper    (gold_next_upper),
      .load          (gold_load),
      .load_value    (gold_load_value),
      .read_data     (gold_read_data)
  );

  beq_regs_coef #(
      .NTAPS(NTAPS),
      .NCOEF(NCOEF)
  ) u_changed (
      .clk           (clk),
      .rst_n         (rst_n),
      .complete      (complete),
      .write         (write),
      .pwdata        (pwdata),
      .tap_hot       (tap_hot),
      .level_hot     (level_hot),
      .h1_hot        (h1_hot),
      .mask_hot      (mask_hot),
      .flags_hot     (flags_hot),
      .limit_hot     (limit_hot),
      .commit        (commit),
      .coef_reset    (coef_reset),
      .coef          (coef),
      .clamp         (clamp),
      .written       (written),
      .mask          (mask),
      .limit_lower   (limit_lower),
      .limit_upper   (limit_upper),
      .next_lower    (next_lower),
      .next_upper    (next_upper),
      .load          (load),
      .load_value    (load_value),
      .read_data     (read_data)
  );

  // EVERY OUTPUT BUT THE MAIN TAP'S MASK BIT
  always @* begin
    if (!first) begin
      assert (written == gold_written);
      assert ({mask[NCOEF-1:MAIN+1], mask[MAIN-1:0]} == {gold_mask[NCOEF-1:MAIN+1], gold_mask[MAIN-1:0]});
      assert (limit_lower == gold_limit_lower);
      assert (limit_upper == gold_limit_upper);
      assert (next_lower == gold_next_lower);
      assert (next_upper == gold_next_upper);
      assert (load == gold_load);
      assert (load_value == gold_load_value);
      assert (read_data == gold_read_data);
    end
  end

endmodule
