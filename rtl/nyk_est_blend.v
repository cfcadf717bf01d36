// Rounded linear blend of two table entries, seven cycles from start to result.
`include "nyk_defs.vh"

module nyk_est_blend #(
    parameter VALUE_W    = `NYK_ESTIMATE_W,
    parameter FRACTION_W = 7
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  start,
    input  wire [   VALUE_W-1:0] low,       // signed
    input  wire [   VALUE_W-1:0] high,      // signed
    input  wire [FRACTION_W-1:0] fraction,  // high weight in 2^-FRACTION_W
    output reg  [   VALUE_W-1:0] result     // signed
);

  localparam DIFFERENCE_W = VALUE_W + 1;
  localparam WEIGHT_W = FRACTION_W + 1 + (FRACTION_W + 1) % 2;
  localparam PRODUCT_W = DIFFERENCE_W + WEIGHT_W;
  localparam SUM_W = PRODUCT_W;
  localparam [FRACTION_W-1:0] HALF = 1 << (FRACTION_W - 1);

  // DIFFERENCE
  reg signed [DIFFERENCE_W-1:0] difference_reg;
  reg [VALUE_W-1:0] low_reg;
  reg [FRACTION_W-1:0] fraction_reg;
  reg multiply_reg;

  always @(posedge clk) begin
    if (start) begin
      difference_reg <= $signed({high[VALUE_W-1], high}) - $signed({low[VALUE_W-1], low});
      low_reg        <= low;
      fraction_reg   <= fraction;
    end
  end

  always @(posedge clk) begin
    if (rst) multiply_reg <= 1'b0;
    else multiply_reg <= start;
  end

  // PRODUCT
  wire [PRODUCT_W-1:0] product;

  nyk_est_multiply #(
      .MULTIPLICAND_W(DIFFERENCE_W),
      .MULTIPLIER_W  (WEIGHT_W)
  ) u_multiply (
      .clk         (clk),
      .rst         (rst),
      .start       (multiply_reg),
      .multiplicand(difference_reg),
      .multiplier  ({{(WEIGHT_W - FRACTION_W) {1'b0}}, fraction_reg}),
      .product     (product)
  );

  // ROUND AND ADD
  // The rounding half sits in the zero bits below the scaled low value, and
  // the blend never leaves the span of its inputs, so the top bits of the sum
  // are sign copies.
  wire [SUM_W-1:0] low_rounded = {
    {(SUM_W - VALUE_W - FRACTION_W) {low_reg[VALUE_W-1]}}, low_reg, HALF
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] sum = low_rounded + product;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    result <= sum[FRACTION_W+:VALUE_W];
  end

endmodule
