// Per-frame moments, log features, table lookup and scale tracker of the estimator.
`include "nyk_defs.vh"

module nyk_est_frame #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire                                    snapshot_valid,
    input  wire [             `NYK_EST_BEAT_W-1:0] snapshot_beats,
    input  wire [`NYK_EST_BINS*`NYK_EST_BIN_W-1:0] snapshot_bins,   // class above level
    output wire                                    result_valid,
    output wire [             `NYK_ESTIMATE_W-1:0] result_snr
);

  // WIDTHS
  localparam CLASSES = 2;
  localparam LEVEL_W = 4;
  localparam BIN_W = `NYK_EST_BIN_W;
  localparam BIN_SHIFT = 4;  // log2 of BIN_W
  localparam BEAT_W = `NYK_EST_BEAT_W;
  localparam COUNT_W = 16;
  localparam SUM1_W = 20;
  localparam SUM2_W = 24;
  localparam VARIANCE_W = 40;
  localparam VARIANCE_HALF_W = VARIANCE_W / 2;
  localparam LOG_W = 16;
  localparam LOG_INDEX_W = 7;
  localparam LOG_TABLE_W = 10;
  localparam ODDS_W = 17;
  localparam RATIO_W = 18;
  localparam VALUE_W = `NYK_ESTIMATE_W;
  localparam FRACTION_W = 7;
  localparam ROW_W = 4;
  localparam COLUMN_W = 7;
  localparam INDEX_W = 10;
  localparam TRACK_W = 19;
  localparam TRACK_FRACTION_W = 8;
  localparam TRACKED_W = TRACK_W - TRACK_FRACTION_W;
  localparam TRACK_COUNT_W = 5;
  localparam SHIFT_W = 3;
  localparam STEP_W = 6;

  // Multiplier operands, unsigned values widened to signed even widths
  localparam SQUARE_A_W = SUM2_W + 1;
  localparam SQUARE_B_W = COUNT_W + 2;
  localparam CROSS_A_W = SUM1_W + 1;
  localparam CROSS_B_W = SUM1_W + 2;
  localparam PRODUCT_W = 2 * VALUE_W;

  localparam ROW_OFFSET_W = TRACKED_W + 2;
  localparam ROW_CLAMPED_W = ROW_W + FRACTION_W;
  localparam COLUMN_OFFSET_W = ODDS_W + 2;
  localparam COLUMN_CLAMPED_W = COLUMN_W + FRACTION_W;
  localparam ERROR_DIFFERENCE_W = RATIO_W + 1;
  localparam STEP_CLAMPED_W = 21;
  localparam TRACK_SUM_W = STEP_CLAMPED_W + 1;

  localparam [BEAT_W-1:0] BEAT_LIMIT = {BEAT_W{1'b1}};
  localparam [COUNT_W-1:0] MIN_COUNT = 4 * LIFT;

  // TABLE GRID AND LIMITS
  localparam signed [ROW_OFFSET_W-1:0] ROW_BASE = 640;
  localparam signed [ROW_OFFSET_W-1:0] ROW_LIMIT = 1279;
  localparam signed [COLUMN_OFFSET_W-1:0] COLUMN_BASE = 2816;
  localparam signed [COLUMN_OFFSET_W-1:0] COLUMN_LIMIT = 9983;
  localparam [INDEX_W-1:0] COLUMNS = 79;
  localparam signed [TRACK_SUM_W-1:0] TRACK_HIGH = 163840;
  localparam signed [TRACK_SUM_W-1:0] TRACK_LOW = -163840;
  localparam signed [ERROR_DIFFERENCE_W-1:0] ERROR_HIGH = 32767;
  localparam signed [ERROR_DIFFERENCE_W-1:0] ERROR_LOW = -32767;
  localparam [TRACK_COUNT_W-1:0] TRACK_COUNT_MAX = 31;

  // SCHEDULE
  // Steps count cycles from the one after the snapshot. Each name is the step
  // in which the operation's inputs are read. Every step holds at most one
  // add or compare per value, and the products are built one Booth digit a
  // cycle, so the sequence is long but shallow.
  localparam STEP_BIN_LAST = 15;  // levels 15 down to 0
  localparam STEP_COUNT_FIRST = 1;
  localparam STEP_COUNT_LAST = 16;
  localparam STEP_SUM1_FIRST = 2;
  localparam STEP_SUM1_LAST = 16;
  localparam STEP_SUM3_FIRST = 3;
  localparam STEP_SUM3_LAST = 17;
  localparam STEP_FIFTEEN = 17;  // also the first skip test and the S1_0 log
  localparam STEP_DEFICIT = 18;  // also S2 and the S1_1 log
  localparam STEP_LOG_DEFICIT_0 = 19;
  localparam STEP_LOG_DEFICIT_1 = 20;
  localparam LOG_LATENCY = 4;  // operand register and three stages
  localparam STEP_LOG_SUM1_0_DONE = STEP_FIFTEEN + LOG_LATENCY;
  localparam STEP_LOG_SUM1_1_DONE = STEP_DEFICIT + LOG_LATENCY;
  localparam STEP_ODDS_0 = STEP_LOG_DEFICIT_0 + LOG_LATENCY;
  localparam STEP_ODDS_1 = STEP_LOG_DEFICIT_1 + LOG_LATENCY;
  localparam STEP_SELECT = STEP_ODDS_1 + 1;
  localparam STEP_PRODUCTS = STEP_SELECT + 1;  // n S2 and S1^2 start
  localparam STEP_VARIANCE_LOW = STEP_PRODUCTS + CROSS_B_W / 2 + 1;
  localparam STEP_VARIANCE_HIGH = STEP_VARIANCE_LOW + 1;
  localparam STEP_LOG_VARIANCE = STEP_VARIANCE_HIGH + 1;
  localparam STEP_RATIO = STEP_LOG_VARIANCE + LOG_LATENCY;
  localparam STEP_OFFSET = STEP_SELECT + 1;
  localparam STEP_COLUMN = STEP_OFFSET + 1;
  localparam STEP_CLAMP = STEP_COLUMN + 1;
  localparam STEP_ROW_START = STEP_CLAMP + 1;
  localparam STEP_INDEX = STEP_ROW_START + 1;
  localparam STEP_READ_RIGHT = STEP_INDEX + 1;
  localparam STEP_READ_UP = STEP_INDEX + 2;
  localparam STEP_READ_UP_RIGHT = STEP_INDEX + 3;
  localparam STEP_CORNER_NEAR = STEP_INDEX + 2;  // table words arrive two steps after the index
  localparam STEP_BLEND_NEAR = STEP_CORNER_NEAR + 1;
  localparam STEP_CORNER_FAR = STEP_CORNER_NEAR + 2;
  localparam STEP_BLEND_FAR = STEP_CORNER_FAR + 1;
  localparam BLEND_LATENCY = 7;
  localparam STEP_BLEND_ROW = STEP_BLEND_FAR + BLEND_LATENCY;
  localparam STEP_RESULT = STEP_BLEND_ROW + BLEND_LATENCY;
  localparam STEP_ERROR = STEP_RESULT;
  localparam STEP_SHIFT = STEP_ERROR + 1;
  localparam STEP_PRODUCT = STEP_SHIFT + 1;
  localparam STEP_SCALE = STEP_PRODUCT + VALUE_W / 2 + 1;
  localparam STEP_STEP = STEP_SCALE + 1;
  localparam STEP_SUM = STEP_STEP + 1;
  localparam STEP_TRACK = STEP_SUM + 1;
  localparam STEP_LAST = STEP_TRACK;

  integer class_index;

  // STEP COUNTER
  reg busy_reg;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_LAST:0] at;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (snapshot_valid) begin
      busy_reg <= 1'b1;
      step_reg <= {STEP_W{1'b0}};
    end else if (busy_reg) begin
      busy_reg <= (step_reg != STEP_LAST[STEP_W-1:0]);
      step_reg <= step_reg + 1'b1;
    end
  end

  integer step_index;
  always @(*) begin
    for (step_index = 0; step_index <= STEP_LAST; step_index = step_index + 1) begin
      at[step_index] = busy_reg && (step_reg == step_index[STEP_W-1:0]);
    end
  end

  wire issue_bin = busy_reg && (step_reg <= STEP_BIN_LAST[STEP_W-1:0]);
  wire add_count = busy_reg && (step_reg >= STEP_COUNT_FIRST[STEP_W-1:0]) &&
      (step_reg <= STEP_COUNT_LAST[STEP_W-1:0]);
  wire add_sum1 = busy_reg && (step_reg >= STEP_SUM1_FIRST[STEP_W-1:0]) &&
      (step_reg <= STEP_SUM1_LAST[STEP_W-1:0]);
  wire add_sum3 = busy_reg && (step_reg >= STEP_SUM3_FIRST[STEP_W-1:0]) &&
      (step_reg <= STEP_SUM3_LAST[STEP_W-1:0]);

  // MOMENTS
  // Levels run from 15 down to 0 through three chained running sums: the
  // count T_k of levels k and above, W_k = T_15 + ... + T_k and the sum of
  // the W_k. Then S1 = W_1, and the last sum is (S2 + S1) / 2, so no step
  // needs a product. Each sum lags the one it adds by a step.
  wire [LEVEL_W-1:0] level = ~step_reg[LEVEL_W-1:0];
  reg [BIN_W-1:0] bin_reg[0:CLASSES-1];
  reg [COUNT_W-1:0] count_reg[0:CLASSES-1];
  reg [SUM1_W-1:0] sum1_reg[0:CLASSES-1];
  reg [SUM2_W-1:0] sum3_reg[0:CLASSES-1];

  always @(posedge clk) begin
    if (issue_bin) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        bin_reg[class_index] <= snapshot_bins[{class_index[0], level, {BIN_SHIFT{1'b0}}}+:BIN_W];
      end
    end
  end

  always @(posedge clk) begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (at[0]) begin
        count_reg[class_index] <= {COUNT_W{1'b0}};
        sum1_reg[class_index]  <= {SUM1_W{1'b0}};
        sum3_reg[class_index]  <= {SUM2_W{1'b0}};
      end else begin
        if (add_count) count_reg[class_index] <= count_reg[class_index] + bin_reg[class_index];
        if (add_sum1) begin
          sum1_reg[class_index] <= sum1_reg[class_index] +
              {{(SUM1_W - COUNT_W) {1'b0}}, count_reg[class_index]};
        end
        if (add_sum3) begin
          sum3_reg[class_index] <= sum3_reg[class_index] +
              {{(SUM2_W - SUM1_W) {1'b0}}, sum1_reg[class_index]};
        end
      end
    end
  end

  // DEFICITS, S2 AND SKIP
  // A skipped window leaves no trace: no result and no tracker step.
  reg [SUM1_W-1:0] fifteen_reg[0:CLASSES-1];
  reg [SUM1_W-1:0] deficit_reg[0:CLASSES-1];
  reg [SUM2_W-1:0] sum2_reg[0:CLASSES-1];
  reg skip_reg;
  wire [VARIANCE_W-1:0] variance;

  always @(posedge clk) begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (at[STEP_FIFTEEN]) begin
        fifteen_reg[class_index] <= {count_reg[class_index], {LEVEL_W{1'b0}}} -
            {{(SUM1_W - COUNT_W) {1'b0}}, count_reg[class_index]};
      end
      if (at[STEP_DEFICIT]) begin
        deficit_reg[class_index] <= fifteen_reg[class_index] - sum1_reg[class_index];
        sum2_reg[class_index] <= {sum3_reg[class_index][SUM2_W-2:0], 1'b0} -
            {{(SUM2_W - SUM1_W) {1'b0}}, sum1_reg[class_index]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      skip_reg <= 1'b0;
    end else if (at[STEP_FIFTEEN]) begin
      skip_reg <= (snapshot_beats == BEAT_LIMIT) || (count_reg[0] < MIN_COUNT) ||
          (count_reg[1] < MIN_COUNT) || (sum1_reg[0] == {SUM1_W{1'b0}}) ||
          (sum1_reg[1] == {SUM1_W{1'b0}});
    end else if (at[STEP_LOG_DEFICIT_0]) begin
      skip_reg <= skip_reg || (deficit_reg[0] == {SUM1_W{1'b0}}) ||
          (deficit_reg[1] == {SUM1_W{1'b0}});
    end else if (at[STEP_LOG_VARIANCE]) begin
      skip_reg <= skip_reg || (variance == {VARIANCE_W{1'b0}});
    end
  end

  // LOGARITHMS
  wire [LOG_INDEX_W-1:0] log_index;
  wire [LOG_TABLE_W-1:0] log_value;
  wire [LOG_W-1:0] log_result;
  reg [VARIANCE_W-1:0] log_operand_reg;

  always @(posedge clk) begin
    if (at[STEP_FIFTEEN]) log_operand_reg <= {{(VARIANCE_W - SUM1_W) {1'b0}}, sum1_reg[0]};
    if (at[STEP_DEFICIT]) log_operand_reg <= {{(VARIANCE_W - SUM1_W) {1'b0}}, sum1_reg[1]};
    if (at[STEP_LOG_DEFICIT_0]) log_operand_reg <= {{(VARIANCE_W - SUM1_W) {1'b0}}, deficit_reg[0]};
    if (at[STEP_LOG_DEFICIT_1]) log_operand_reg <= {{(VARIANCE_W - SUM1_W) {1'b0}}, deficit_reg[1]};
    if (at[STEP_LOG_VARIANCE]) log_operand_reg <= variance;
  end

  nyk_est_log #(
      .VALUE_W   (VARIANCE_W),
      .FRACTION_W(LOG_INDEX_W),
      .TABLE_W   (LOG_TABLE_W),
      .RESULT_W  (LOG_W)
  ) u_log (
      .clk      (clk),
      .operand  (log_operand_reg),
      .log_index(log_index),
      .log_value(log_value),
      .result   (log_result)
  );

  // LOG ODDS AND AMPLITUDE CLASS
  reg [LOG_W-1:0] log_sum1_reg[0:CLASSES-1];
  reg signed [ODDS_W-1:0] odds_reg[0:CLASSES-1];
  reg [COUNT_W-1:0] amplitude_count_reg;
  reg [SUM1_W-1:0] amplitude_sum1_reg;
  reg [SUM2_W-1:0] amplitude_sum2_reg;
  reg [LOG_W-1:0] amplitude_log_sum1_reg;
  reg signed [ODDS_W-1:0] amplitude_odds_reg;
  wire amplitude = (odds_reg[1] <= odds_reg[0]);

  always @(posedge clk) begin
    if (at[STEP_LOG_SUM1_0_DONE]) log_sum1_reg[0] <= log_result;
    if (at[STEP_LOG_SUM1_1_DONE]) log_sum1_reg[1] <= log_result;
    if (at[STEP_ODDS_0])
      odds_reg[0] <= $signed({1'b0, log_sum1_reg[0]}) - $signed({1'b0, log_result});
    if (at[STEP_ODDS_1])
      odds_reg[1] <= $signed({1'b0, log_sum1_reg[1]}) - $signed({1'b0, log_result});
    if (at[STEP_SELECT]) begin
      amplitude_count_reg    <= count_reg[amplitude];
      amplitude_sum1_reg     <= sum1_reg[amplitude];
      amplitude_sum2_reg     <= sum2_reg[amplitude];
      amplitude_log_sum1_reg <= log_sum1_reg[amplitude];
      amplitude_odds_reg     <= odds_reg[amplitude];
    end
  end

  // NORMALIZED VARIANCE
  // V = n S2 - S1^2 from two sequential products, subtracted in two halves
  // with the borrow carried a step.
  wire start_products = at[STEP_PRODUCTS];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQUARE_A_W+SQUARE_B_W-1:0] square_product;
  wire [CROSS_A_W+CROSS_B_W-1:0] cross_product;
  /* verilator lint_on UNUSEDSIGNAL */

  nyk_est_multiply #(
      .MULTIPLICAND_W(SQUARE_A_W),
      .MULTIPLIER_W  (SQUARE_B_W)
  ) u_square (
      .clk         (clk),
      .rst         (rst),
      .start       (start_products),
      .multiplicand({{(SQUARE_A_W - SUM2_W) {1'b0}}, amplitude_sum2_reg}),
      .multiplier  ({{(SQUARE_B_W - COUNT_W) {1'b0}}, amplitude_count_reg}),
      .product     (square_product)
  );

  nyk_est_multiply #(
      .MULTIPLICAND_W(CROSS_A_W),
      .MULTIPLIER_W  (CROSS_B_W)
  ) u_cross (
      .clk         (clk),
      .rst         (rst),
      .start       (start_products),
      .multiplicand({{(CROSS_A_W - SUM1_W) {1'b0}}, amplitude_sum1_reg}),
      .multiplier  ({{(CROSS_B_W - SUM1_W) {1'b0}}, amplitude_sum1_reg}),
      .product     (cross_product)
  );

  reg [VARIANCE_HALF_W-1:0] variance_low_reg;
  reg [VARIANCE_HALF_W-1:0] variance_high_reg;
  reg borrow_reg;
  wire [VARIANCE_HALF_W:0] variance_low_difference =
      {1'b0, square_product[VARIANCE_HALF_W-1:0]} - {1'b0, cross_product[VARIANCE_HALF_W-1:0]};

  always @(posedge clk) begin
    if (at[STEP_VARIANCE_LOW]) begin
      variance_low_reg <= variance_low_difference[VARIANCE_HALF_W-1:0];
      borrow_reg       <= variance_low_difference[VARIANCE_HALF_W];
    end
    if (at[STEP_VARIANCE_HIGH]) begin
      variance_high_reg <= square_product[VARIANCE_W-1:VARIANCE_HALF_W] -
          cross_product[VARIANCE_W-1:VARIANCE_HALF_W] -
          {{(VARIANCE_HALF_W - 1) {1'b0}}, borrow_reg};
    end
  end

  assign variance = {variance_high_reg, variance_low_reg};

  reg signed [RATIO_W-1:0] ratio_reg;

  always @(posedge clk) begin
    if (at[STEP_RATIO]) begin
      ratio_reg <= $signed({2'b00, log_result}) - $signed({1'b0, amplitude_log_sum1_reg, 1'b0});
    end
  end

  // GRID POSITION
  reg signed [TRACK_W-1:0] track_reg;
  reg [TRACK_COUNT_W-1:0] track_count_reg;
  wire signed [TRACKED_W-1:0] tracked = track_reg[TRACK_W-1:TRACK_FRACTION_W];
  wire signed [ROW_OFFSET_W-1:0] tracked_row = {
    {(ROW_OFFSET_W - TRACKED_W) {tracked[TRACKED_W-1]}}, tracked
  };
  wire signed [COLUMN_OFFSET_W-1:0] tracked_column = {
    {(COLUMN_OFFSET_W - TRACKED_W) {tracked[TRACKED_W-1]}}, tracked
  };
  wire signed [COLUMN_OFFSET_W-1:0] odds_wide = {
    {(COLUMN_OFFSET_W - ODDS_W) {amplitude_odds_reg[ODDS_W-1]}}, amplitude_odds_reg
  };
  reg signed [ROW_OFFSET_W-1:0] row_offset_reg;
  reg signed [COLUMN_OFFSET_W-1:0] column_base_reg;
  reg signed [COLUMN_OFFSET_W-1:0] column_offset_reg;
  reg [ROW_W-1:0] row_reg;
  reg [FRACTION_W-1:0] row_fraction_reg;
  reg [COLUMN_W-1:0] column_reg;
  reg [FRACTION_W-1:0] column_fraction_reg;
  reg outside_reg;
  reg [ROW_CLAMPED_W-1:0] row_clamped;
  reg [COLUMN_CLAMPED_W-1:0] column_clamped;
  wire column_outside = column_offset_reg[COLUMN_OFFSET_W-1] || (column_offset_reg > COLUMN_LIMIT);

  always @(*) begin
    if (row_offset_reg[ROW_OFFSET_W-1]) row_clamped = {ROW_CLAMPED_W{1'b0}};
    else if (row_offset_reg > ROW_LIMIT) row_clamped = ROW_LIMIT[ROW_CLAMPED_W-1:0];
    else row_clamped = row_offset_reg[ROW_CLAMPED_W-1:0];
    if (column_offset_reg[COLUMN_OFFSET_W-1]) column_clamped = {COLUMN_CLAMPED_W{1'b0}};
    else if (column_offset_reg > COLUMN_LIMIT) column_clamped = COLUMN_LIMIT[COLUMN_CLAMPED_W-1:0];
    else column_clamped = column_offset_reg[COLUMN_CLAMPED_W-1:0];
  end

  always @(posedge clk) begin
    if (at[STEP_OFFSET]) begin
      row_offset_reg  <= tracked_row + ROW_BASE;
      column_base_reg <= odds_wide + COLUMN_BASE;
    end
    if (at[STEP_COLUMN]) column_offset_reg <= column_base_reg - tracked_column;
    if (at[STEP_CLAMP]) begin
      row_reg             <= row_clamped[ROW_CLAMPED_W-1:FRACTION_W];
      row_fraction_reg    <= row_clamped[FRACTION_W-1:0];
      column_reg          <= column_clamped[COLUMN_CLAMPED_W-1:FRACTION_W];
      column_fraction_reg <= column_clamped[FRACTION_W-1:0];
      outside_reg         <= column_outside;
    end
  end

  // TABLE READS
  // The four grid points around the position are read in turn from the one
  // table: lower left, lower right, upper left, upper right.
  reg  [INDEX_W-1:0] row_start_reg;
  reg  [INDEX_W-1:0] base_index_reg;
  reg  [INDEX_W-1:0] table_index_reg;
  wire [INDEX_W-1:0] base_index = row_start_reg + {{(INDEX_W - COLUMN_W) {1'b0}}, column_reg};
  wire [VALUE_W-1:0] cell_snr;
  wire [VALUE_W-1:0] cell_variance;
  wire [VALUE_W-1:0] cell_gain;

  always @(posedge clk) begin
    if (at[STEP_ROW_START]) row_start_reg <= {{(INDEX_W - ROW_W) {1'b0}}, row_reg} * COLUMNS;
    if (at[STEP_INDEX]) begin
      base_index_reg  <= base_index;
      table_index_reg <= base_index;
    end
    if (at[STEP_READ_RIGHT]) table_index_reg <= base_index_reg + 1'b1;
    if (at[STEP_READ_UP]) table_index_reg <= base_index_reg + COLUMNS;
    if (at[STEP_READ_UP_RIGHT]) table_index_reg <= base_index_reg + COLUMNS + 1'b1;
  end

  nyk_est_table u_table (
      .log_index    (log_index),
      .log_value    (log_value),
      .cell_index   (table_index_reg),
      .cell_snr     (cell_snr),
      .cell_variance(cell_variance),
      .cell_gain    (cell_gain)
  );

  reg [VALUE_W-1:0] cell_snr_reg;
  reg [VALUE_W-1:0] cell_variance_reg;
  reg [VALUE_W-1:0] cell_gain_reg;
  reg [VALUE_W-1:0] corner_snr_reg;
  reg [VALUE_W-1:0] corner_variance_reg;
  reg signed [VALUE_W-1:0] gain_reg;

  always @(posedge clk) begin
    cell_snr_reg      <= cell_snr;
    cell_variance_reg <= cell_variance;
    cell_gain_reg     <= cell_gain;
  end

  always @(posedge clk) begin
    if (at[STEP_CORNER_NEAR] || at[STEP_CORNER_FAR]) begin
      corner_snr_reg      <= cell_snr_reg;
      corner_variance_reg <= cell_variance_reg;
    end
    if (at[STEP_CORNER_NEAR]) gain_reg <= cell_gain_reg;
  end

  // INTERPOLATION
  // Columns on both rows at once, then between the rows in the near units.
  wire blend_row = at[STEP_BLEND_ROW];
  wire start_near = at[STEP_BLEND_NEAR] || blend_row;
  wire start_far = at[STEP_BLEND_FAR];
  wire [VALUE_W-1:0] near_snr;
  wire [VALUE_W-1:0] near_variance;
  wire [VALUE_W-1:0] far_snr;
  wire [VALUE_W-1:0] far_variance;

  nyk_est_blend #(
      .VALUE_W   (VALUE_W),
      .FRACTION_W(FRACTION_W)
  ) u_near_snr (
      .clk     (clk),
      .rst     (rst),
      .start   (start_near),
      .low     (blend_row ? near_snr : corner_snr_reg),
      .high    (blend_row ? far_snr : cell_snr_reg),
      .fraction(blend_row ? row_fraction_reg : column_fraction_reg),
      .result  (near_snr)
  );

  nyk_est_blend #(
      .VALUE_W   (VALUE_W),
      .FRACTION_W(FRACTION_W)
  ) u_near_variance (
      .clk     (clk),
      .rst     (rst),
      .start   (start_near),
      .low     (blend_row ? near_variance : corner_variance_reg),
      .high    (blend_row ? far_variance : cell_variance_reg),
      .fraction(blend_row ? row_fraction_reg : column_fraction_reg),
      .result  (near_variance)
  );

  nyk_est_blend #(
      .VALUE_W   (VALUE_W),
      .FRACTION_W(FRACTION_W)
  ) u_far_snr (
      .clk     (clk),
      .rst     (rst),
      .start   (start_far),
      .low     (corner_snr_reg),
      .high    (cell_snr_reg),
      .fraction(column_fraction_reg),
      .result  (far_snr)
  );

  nyk_est_blend #(
      .VALUE_W   (VALUE_W),
      .FRACTION_W(FRACTION_W)
  ) u_far_variance (
      .clk     (clk),
      .rst     (rst),
      .start   (start_far),
      .low     (corner_variance_reg),
      .high    (cell_variance_reg),
      .fraction(column_fraction_reg),
      .result  (far_variance)
  );

  assign result_valid = at[STEP_RESULT] && !skip_reg;
  assign result_snr   = near_snr;

  // TRACKER
  reg signed [ERROR_DIFFERENCE_W-1:0] error_difference_reg;
  reg signed [VALUE_W-1:0] error_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg [SHIFT_W-1:0] shift;
  reg signed [PRODUCT_W-1:0] scaled_reg;
  reg signed [STEP_CLAMPED_W-1:0] track_step_reg;
  reg signed [TRACK_SUM_W-1:0] track_sum_reg;
  wire [PRODUCT_W-1:0] step_product;
  wire update_track = at[STEP_TRACK] && !skip_reg && !outside_reg;
  wire signed [ERROR_DIFFERENCE_W-1:0] variance_estimate_wide = {
    {(ERROR_DIFFERENCE_W - VALUE_W) {near_variance[VALUE_W-1]}}, near_variance
  };
  wire [PRODUCT_W-STEP_CLAMPED_W:0] step_top = scaled_reg[PRODUCT_W-1:STEP_CLAMPED_W-1];
  // Limit the step to 21 bits first. Any step beyond that takes the tracker
  // to a bound from every T, as the unlimited sum would.
  wire step_inside = (&step_top) || !(|step_top);

  // Weight 1/2^s with s = min(5, floor(log2(m + 1)))
  always @(*) begin
    if (track_count_reg == TRACK_COUNT_MAX) shift = 3'd5;
    else if (track_count_reg >= 5'd15) shift = 3'd4;
    else if (track_count_reg >= 5'd7) shift = 3'd3;
    else if (track_count_reg >= 5'd3) shift = 3'd2;
    else if (track_count_reg >= 5'd1) shift = 3'd1;
    else shift = 3'd0;
  end

  // e G, signed by signed
  nyk_est_multiply #(
      .MULTIPLICAND_W(VALUE_W),
      .MULTIPLIER_W  (VALUE_W)
  ) u_step (
      .clk         (clk),
      .rst         (rst),
      .start       (at[STEP_PRODUCT]),
      .multiplicand(error_reg),
      .multiplier  (gain_reg),
      .product     (step_product)
  );

  always @(posedge clk) begin
    if (at[STEP_ERROR]) error_difference_reg <= ratio_reg - variance_estimate_wide;
    if (at[STEP_SHIFT]) begin
      shift_reg <= shift;
      if (error_difference_reg > ERROR_HIGH) error_reg <= ERROR_HIGH[VALUE_W-1:0];
      else if (error_difference_reg < ERROR_LOW) error_reg <= ERROR_LOW[VALUE_W-1:0];
      else error_reg <= error_difference_reg[VALUE_W-1:0];
    end
    if (at[STEP_SCALE]) scaled_reg <= $signed(step_product) >>> shift_reg;
    if (at[STEP_STEP]) begin
      if (step_inside) track_step_reg <= scaled_reg[STEP_CLAMPED_W-1:0];
      else
        track_step_reg <= {
          scaled_reg[PRODUCT_W-1], {(STEP_CLAMPED_W - 1) {~scaled_reg[PRODUCT_W-1]}}
        };
    end
    if (at[STEP_SUM]) begin
      track_sum_reg <= $signed({{(TRACK_SUM_W - TRACK_W) {track_reg[TRACK_W-1]}}, track_reg}) +
          $signed({track_step_reg[STEP_CLAMPED_W-1], track_step_reg});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      track_reg       <= {TRACK_W{1'b0}};
      track_count_reg <= {TRACK_COUNT_W{1'b0}};
    end else if (update_track) begin
      if (track_sum_reg > TRACK_HIGH) track_reg <= TRACK_HIGH[TRACK_W-1:0];
      else if (track_sum_reg < TRACK_LOW) track_reg <= TRACK_LOW[TRACK_W-1:0];
      else track_reg <= track_sum_reg[TRACK_W-1:0];
      if (track_count_reg != TRACK_COUNT_MAX) track_count_reg <= track_count_reg + 1'b1;
    end
  end

endmodule
