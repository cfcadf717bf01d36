// Pipelined base-2 logarithm in 1/1024 octave, three cycles from operand to result.
`include "nyk_defs.vh"

module nyk_est_log #(
    parameter VALUE_W    = 40,
    parameter FRACTION_W = 7,   // table index bits
    parameter TABLE_W    = 10,  // 1/1024 octave
    parameter RESULT_W   = 16
) (
    input  wire                  clk,
    input  wire [   VALUE_W-1:0] operand,
    output wire [FRACTION_W-1:0] log_index,  // to the shared log table
    input  wire [   TABLE_W-1:0] log_value,
    output reg  [  RESULT_W-1:0] result
);

  localparam POSITION_W = RESULT_W - TABLE_W;
  localparam [POSITION_W-1:0] TOP_BIT = VALUE_W - 1;

  integer bit_index;

  // LEADING ONE
  reg [POSITION_W-1:0] position;
  reg [VALUE_W-1:0] value_reg;
  reg [POSITION_W-1:0] position_1_reg;

  always @(*) begin
    position = {POSITION_W{1'b0}};
    for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin
      if (operand[bit_index]) position = bit_index[POSITION_W-1:0];
    end
  end

  always @(posedge clk) begin
    value_reg      <= operand;
    position_1_reg <= position;
  end

  // NORMALIZE
  // The seven bits below the leading one, zero-filled under bit 0. The rest
  // of the shifted word is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VALUE_W-1:0] normalized = value_reg << (TOP_BIT - position_1_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FRACTION_W-1:0] fraction_reg;
  reg [POSITION_W-1:0] position_2_reg;

  always @(posedge clk) begin
    fraction_reg   <= normalized[VALUE_W-2-:FRACTION_W];
    position_2_reg <= position_1_reg;
  end

  // TABLE
  // LOG[f] stays below 1024, so the integer part is a plain concatenation.
  assign log_index = fraction_reg;

  always @(posedge clk) begin
    result <= {position_2_reg, log_value};
  end

endmodule
