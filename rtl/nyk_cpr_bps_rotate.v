// Test rotation of one symbol pair by a constant angle and, when mirrored, by its negative.
`include "nyk_defs.vh"

module nyk_cpr_bps_rotate #(
    parameter integer COSINE   = 256,
    parameter integer SINE     = 0,
    parameter integer MIRRORED = 1
) (
    input wire clk,
    input wire [`NYK_CPR_PAIR_W-1:0] pair_data,  // held in c+7
    output wire [(MIRRORED+1)*`NYK_CPR_TEST_PAIR_W-1:0] rotated  // held in c+9, negative angle low
);

  localparam SYMBOLS = 2;
  localparam NCO_W = `NYK_CPR_NCO_W;
  localparam NCO_SLOT_W = `NYK_CPR_NCO_SLOT_W;
  localparam ROT_W = `NYK_CPR_ROT_W;
  localparam TEST_W = `NYK_CPR_TEST_W;
  localparam TEST_SLOT_W = 2 * TEST_W;
  localparam TEST_PAIR_W = `NYK_CPR_TEST_PAIR_W;
  localparam PRODUCT_W = NCO_W + ROT_W;
  localparam DIGITS = ROT_W + 1;
  localparam SHIFT = ROT_W - 1;
  localparam [PRODUCT_W-1:0] ROUND = 1 << (SHIFT - 1);

  // Signed-digit recoding of a constant: the powers of two that are added
  // (negative 0) or subtracted (negative 1). No two digits are adjacent.
  function [DIGITS-1:0] signed_digits;
    input integer value;
    input integer negative;
    integer rest;
    integer position;
    begin
      signed_digits = {DIGITS{1'b0}};
      rest = value;
      for (position = 0; position < DIGITS; position = position + 1) begin
        if (rest % 4 == 1) begin
          signed_digits[position] = (negative == 0);
          rest = rest - 1;
        end else if (rest % 4 == 3) begin
          signed_digits[position] = (negative != 0);
          rest = rest + 1;
        end
        rest = rest / 2;
      end
    end
  endfunction

  localparam [DIGITS-1:0] COSINE_ADDED = signed_digits(COSINE, 0);
  localparam [DIGITS-1:0] COSINE_SUBTRACTED = signed_digits(COSINE, 1);
  localparam [DIGITS-1:0] SINE_ADDED = signed_digits(SINE, 0);
  localparam [DIGITS-1:0] SINE_SUBTRACTED = signed_digits(SINE, 1);

  // Sum of the shifted copies of a factor at the given digits. A constant
  // product is the sum at its added digits less the sum at its subtracted
  // digits, and the difference is left to the next stage.
  function [PRODUCT_W-1:0] shifted_sum;
    input [NCO_W-1:0] factor;
    input [DIGITS-1:0] digits;
    reg [PRODUCT_W-1:0] extended;
    integer position;
    begin
      extended = {{(PRODUCT_W - NCO_W) {factor[NCO_W-1]}}, factor};
      shifted_sum = {PRODUCT_W{1'b0}};
      for (position = 0; position < DIGITS; position = position + 1) begin
        if (digits[position]) shifted_sum = shifted_sum + (extended << position);
      end
    end
  endfunction

  // (sum + 128) >> 8, with the rounding constant added by the caller
  function [TEST_W-1:0] scaled;
    input [PRODUCT_W-1:0] sum;
    reg [SHIFT-1:0] unused_fraction;
    begin
      {scaled, unused_fraction} = sum;
    end
  endfunction

  genvar symbol;
  generate
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_symbol
      wire [NCO_W-1:0] x = pair_data[symbol*NCO_SLOT_W+:NCO_W];
      wire [NCO_W-1:0] y = pair_data[symbol*NCO_SLOT_W+NCO_W+:NCO_W];

      // PRODUCTS
      // Each product is held as its added and subtracted parts, and the
      // subtraction joins the sums of the next stage.
      reg [PRODUCT_W-1:0] x_cosine_added_reg;
      reg [PRODUCT_W-1:0] x_cosine_subtracted_reg;
      reg [PRODUCT_W-1:0] y_cosine_added_reg;
      reg [PRODUCT_W-1:0] y_cosine_subtracted_reg;
      wire [PRODUCT_W-1:0] x_sine_added;
      wire [PRODUCT_W-1:0] x_sine_subtracted;
      wire [PRODUCT_W-1:0] y_sine_added;
      wire [PRODUCT_W-1:0] y_sine_subtracted;

      always @(posedge clk) begin
        x_cosine_added_reg <= shifted_sum(x, COSINE_ADDED);
        x_cosine_subtracted_reg <= shifted_sum(x, COSINE_SUBTRACTED);
        y_cosine_added_reg <= shifted_sum(y, COSINE_ADDED);
        y_cosine_subtracted_reg <= shifted_sum(y, COSINE_SUBTRACTED);
      end

      if (SINE == COSINE) begin : g_shared
        assign x_sine_added = x_cosine_added_reg;
        assign x_sine_subtracted = x_cosine_subtracted_reg;
        assign y_sine_added = y_cosine_added_reg;
        assign y_sine_subtracted = y_cosine_subtracted_reg;
      end else begin : g_own
        reg [PRODUCT_W-1:0] x_sine_added_reg;
        reg [PRODUCT_W-1:0] x_sine_subtracted_reg;
        reg [PRODUCT_W-1:0] y_sine_added_reg;
        reg [PRODUCT_W-1:0] y_sine_subtracted_reg;

        always @(posedge clk) begin
          x_sine_added_reg <= shifted_sum(x, SINE_ADDED);
          x_sine_subtracted_reg <= shifted_sum(x, SINE_SUBTRACTED);
          y_sine_added_reg <= shifted_sum(y, SINE_ADDED);
          y_sine_subtracted_reg <= shifted_sum(y, SINE_SUBTRACTED);
        end

        assign x_sine_added = x_sine_added_reg;
        assign x_sine_subtracted = x_sine_subtracted_reg;
        assign y_sine_added = y_sine_added_reg;
        assign y_sine_subtracted = y_sine_subtracted_reg;
      end

      // NEGATIVE ANGLE
      wire [PRODUCT_W-1:0] u_behind = x_cosine_added_reg + y_sine_added + ROUND -
          x_cosine_subtracted_reg - y_sine_subtracted;
      wire [PRODUCT_W-1:0] v_behind = y_cosine_added_reg + x_sine_subtracted + ROUND -
          y_cosine_subtracted_reg - x_sine_added;
      reg [TEST_SLOT_W-1:0] behind_reg;

      always @(posedge clk) begin
        behind_reg <= {scaled(v_behind), scaled(u_behind)};
      end

      assign rotated[symbol*TEST_SLOT_W+:TEST_SLOT_W] = behind_reg;

      // POSITIVE ANGLE
      if (MIRRORED != 0) begin : g_ahead
        wire [PRODUCT_W-1:0] u_ahead = x_cosine_added_reg + y_sine_subtracted + ROUND -
            x_cosine_subtracted_reg - y_sine_added;
        wire [PRODUCT_W-1:0] v_ahead = y_cosine_added_reg + x_sine_added + ROUND -
            y_cosine_subtracted_reg - x_sine_subtracted;
        reg [TEST_SLOT_W-1:0] ahead_reg;

        always @(posedge clk) begin
          ahead_reg <= {scaled(v_ahead), scaled(u_ahead)};
        end

        assign rotated[TEST_PAIR_W+symbol*TEST_SLOT_W+:TEST_SLOT_W] = ahead_reg;
      end
    end
  endgenerate

endmodule
