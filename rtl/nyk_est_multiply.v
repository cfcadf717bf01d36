// Sequential radix-4 Booth multiplier of two signed operands, one add a cycle.
`include "nyk_defs.vh"

module nyk_est_multiply #(
    parameter MULTIPLICAND_W = 16,
    parameter MULTIPLIER_W   = 16   // even
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   start,
    input  wire [             MULTIPLICAND_W-1:0] multiplicand,
    input  wire [               MULTIPLIER_W-1:0] multiplier,
    output wire [MULTIPLICAND_W+MULTIPLIER_W-1:0] product
);

  localparam DIGITS = MULTIPLIER_W / 2;
  localparam COUNT_W = 5;
  localparam HIGH_W = MULTIPLICAND_W + 2;

  // OPERANDS AND STEP COUNT
  // The product is ready DIGITS + 1 cycles after the start cycle and holds
  // until the next start.
  reg signed [HIGH_W-1:0] multiplicand_reg;
  reg signed [HIGH_W-1:0] high_reg;
  reg [MULTIPLIER_W-1:0] low_reg;
  reg previous_reg;
  reg [COUNT_W-1:0] remaining_reg;

  // BOOTH DIGIT
  wire [2:0] window = {low_reg[1:0], previous_reg};
  wire negate = window[2] && !(&window);
  wire twice = (window == 3'b011) || (window == 3'b100);
  wire zero = (window == 3'b000) || (window == 3'b111);
  wire [HIGH_W-1:0] magnitude = twice ? {multiplicand_reg[HIGH_W-2:0], 1'b0} : multiplicand_reg;
  wire [HIGH_W-1:0] addend = zero ? {HIGH_W{1'b0}} : (magnitude ^ {HIGH_W{negate}});
  wire signed [HIGH_W-1:0] sum = high_reg + addend + {{(HIGH_W - 1) {1'b0}}, negate && !zero};

  always @(posedge clk) begin
    if (rst) begin
      remaining_reg <= {COUNT_W{1'b0}};
    end else if (start) begin
      remaining_reg <= DIGITS[COUNT_W-1:0];
    end else if (remaining_reg != {COUNT_W{1'b0}}) begin
      remaining_reg <= remaining_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      multiplicand_reg <= {{2{multiplicand[MULTIPLICAND_W-1]}}, multiplicand};
      high_reg         <= {HIGH_W{1'b0}};
      low_reg          <= multiplier;
      previous_reg     <= 1'b0;
    end else if (remaining_reg != {COUNT_W{1'b0}}) begin
      high_reg     <= sum >>> 2;
      low_reg      <= {sum[1:0], low_reg[MULTIPLIER_W-1:2]};
      previous_reg <= low_reg[1];
    end
  end

  // The top two bits of the high part are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W+MULTIPLIER_W-1:0] full = {high_reg, low_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  assign product = full[MULTIPLICAND_W+MULTIPLIER_W-1:0];

endmodule
