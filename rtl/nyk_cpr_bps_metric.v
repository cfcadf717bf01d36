// Grid decisions, clipped distances and the beat metric of one rotated symbol pair.
`include "nyk_defs.vh"

module nyk_cpr_bps_metric (
    input  wire                              clk,
    input  wire [  `NYK_CPR_TEST_PAIR_W-1:0] rotated,     // held in c+8, u then v of each symbol
    input  wire [      `NYK_CPR_LEVEL_W-1:0] level,       // read in c+8
    output reg  [`NYK_CPR_BEAT_METRIC_W-1:0] beat_metric  // held in c+12
);

  localparam SYMBOLS = 2;
  localparam VALUES = 2 * SYMBOLS;
  localparam TEST_W = `NYK_CPR_TEST_W;
  localparam LEVEL_W = `NYK_CPR_LEVEL_W;
  localparam DISTANCE_W = LEVEL_W + 2;  // 3A
  localparam ERROR_W = TEST_W + 1;
  localparam CLIP_W = 6;
  localparam [ERROR_W-1:0] ERROR_MAX = `NYK_CPR_ERROR_MAX;
  localparam SQUARE_W = 2 * CLIP_W;
  localparam SQUARE_SUM_W = SQUARE_W + 1;
  localparam METRIC_SHIFT = 4;
  localparam METRIC_W = `NYK_CPR_METRIC_W;

  integer value;
  integer symbol;

  // DECISION
  reg [TEST_W-1:0] magnitude[0:VALUES-1];
  reg [TEST_W-1:0] magnitude_reg[0:VALUES-1];
  reg [VALUES-1:0] outer_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [TEST_W-1:0] word;

  always @(*) begin
    for (value = 0; value < VALUES; value = value + 1) begin
      word = rotated[value*TEST_W+:TEST_W];
      magnitude[value] = word[TEST_W-1] ? ~word + 1'b1 : word;
    end
  end

  always @(posedge clk) begin
    for (value = 0; value < VALUES; value = value + 1) begin
      magnitude_reg[value] <= magnitude[value];
      outer_reg[value] <= magnitude[value] > {{(TEST_W - LEVEL_W - 1) {1'b0}}, level, 1'b0};
    end
    level_reg <= level;
  end

  // CLIPPED ERROR
  wire [DISTANCE_W-1:0] inner_level = {2'b00, level_reg};
  wire [DISTANCE_W-1:0] outer_level = {1'b0, level_reg, 1'b0} + inner_level;
  reg  [   ERROR_W-1:0] error;
  reg  [   ERROR_W-1:0] error_magnitude;
  reg  [    CLIP_W-1:0] clipped                                             [0:VALUES-1];
  reg  [    CLIP_W-1:0] clipped_reg                                         [0:VALUES-1];

  always @(*) begin
    for (value = 0; value < VALUES; value = value + 1) begin
      error = {1'b0, magnitude_reg[value]} -
          {{(ERROR_W - DISTANCE_W) {1'b0}}, outer_reg[value] ? outer_level : inner_level};
      error_magnitude = error[ERROR_W-1] ? ~error + 1'b1 : error;
      if (error_magnitude > ERROR_MAX) clipped[value] = ERROR_MAX[CLIP_W-1:0];
      else clipped[value] = error_magnitude[CLIP_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (value = 0; value < VALUES; value = value + 1) begin
      clipped_reg[value] <= clipped[value];
    end
  end

  // SYMBOL METRIC
  reg [SQUARE_W-1:0] extended;
  reg [SQUARE_SUM_W-1:0] square_sum[0:SYMBOLS-1];
  reg [METRIC_W-1:0] metric_reg[0:SYMBOLS-1];

  always @(*) begin
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin
      square_sum[symbol] = {SQUARE_SUM_W{1'b0}};
      for (value = 2 * symbol; value < 2 * symbol + 2; value = value + 1) begin
        extended = {{(SQUARE_W - CLIP_W) {1'b0}}, clipped_reg[value]};
        square_sum[symbol] = square_sum[symbol] + {1'b0, extended * extended};
      end
    end
  end

  always @(posedge clk) begin
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin
      if (square_sum[symbol][SQUARE_SUM_W-1:METRIC_SHIFT+METRIC_W] != 0) begin
        metric_reg[symbol] <= {METRIC_W{1'b1}};
      end else begin
        metric_reg[symbol] <= square_sum[symbol][METRIC_SHIFT+:METRIC_W];
      end
    end
  end

  // BEAT METRIC
  always @(posedge clk) begin
    beat_metric <= {1'b0, metric_reg[0]} + {1'b0, metric_reg[1]};
  end

endmodule
