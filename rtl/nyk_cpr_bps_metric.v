// Grid decisions, clipped distances and the beat metric of one rotated symbol pair.
`include "nyk_defs.vh"

module nyk_cpr_bps_metric (
    input  wire                              clk,
    input  wire [  `NYK_CPR_TEST_PAIR_W-1:0] rotated,     // held in c+9, u then v of each symbol
    input  wire [      `NYK_CPR_LEVEL_W-1:0] level,       // LEVEL of c+8, held in c+9
    output reg  [`NYK_CPR_BEAT_METRIC_W-1:0] beat_metric  // held in c+12
);

  localparam SYMBOLS = 2;
  localparam VALUES = 2 * SYMBOLS;
  localparam TEST_W = `NYK_CPR_TEST_W;
  localparam LEVEL_W = `NYK_CPR_LEVEL_W;
  localparam ERROR_W = TEST_W + 1;
  localparam CLIP_W = 6;
  localparam [ERROR_W-1:0] ERROR_MAX = `NYK_CPR_ERROR_MAX;
  localparam SQUARE_W = 2 * CLIP_W;
  localparam SQUARE_SUM_W = SQUARE_W + 1;
  localparam METRIC_SHIFT = 4;
  localparam METRIC_W = `NYK_CPR_METRIC_W;

  integer               value;
  integer               symbol;

  // CLIPPED ERROR
  // The error w - sign(w) D is formed for both grid distances D = A and 3A
  // while w is compared with 2A, so that the stage holds one add before the
  // clip instead of three.
  wire    [ERROR_W-1:0] inner = {{(ERROR_W - LEVEL_W) {1'b0}}, level};
  wire    [ERROR_W-1:0] twice = {{(ERROR_W - LEVEL_W - 1) {1'b0}}, level, 1'b0};
  wire    [ERROR_W-1:0] outer = twice + inner;
  reg     [ TEST_W-1:0] word;
  reg     [ERROR_W-1:0] signed_word;
  reg     [ERROR_W-1:0] edge_sum;
  reg     [ERROR_W-1:0] inner_error;
  reg     [ERROR_W-1:0] outer_error;
  reg     [ERROR_W-1:0] error;
  reg     [ERROR_W-1:0] error_magnitude;
  reg                   negative;
  reg                   above;
  reg     [ CLIP_W-1:0] clipped                                                 [0:VALUES-1];
  reg     [ CLIP_W-1:0] clipped_reg                                             [0:VALUES-1];

  always @(*) begin
    for (value = 0; value < VALUES; value = value + 1) begin
      word = rotated[value*TEST_W+:TEST_W];
      negative = word[TEST_W-1];
      signed_word = {negative, word};

      // |w| > 2A as w + 2A < 0 for negative w and w - 2A - 1 >= 0 otherwise
      edge_sum = negative ? signed_word + twice : signed_word + ~twice;
      above = (edge_sum[ERROR_W-1] == negative);

      inner_error = negative ? signed_word + inner : signed_word - inner;
      outer_error = negative ? signed_word + outer : signed_word - outer;
      error = above ? outer_error : inner_error;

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
