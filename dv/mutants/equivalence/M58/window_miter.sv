// Original and mutated window sums side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_cpr_bps_window_miter (
    input wire                                               clk,
    input wire                                               rst,
    input wire [`NYK_CPR_TEST_PHASES*`NYK_CPR_BEAT_METRIC_W-1:0] beat_metric,
    input wire                                               beat_valid,
    input wire [                       `NYK_CPR_WINDOW_W-1:0] window
);

  localparam PHASES = `NYK_CPR_TEST_PHASES;
  localparam METRIC_W = `NYK_CPR_BEAT_METRIC_W;
  localparam SUM_W = `NYK_CPR_SUM_W;
  localparam HALF_W = METRIC_W + 4;
  localparam TAPS = `NYK_CPR_WINDOW_TAPS;
  localparam HALF_TAPS = 9;

  // Every group sum carries 3 << (METRIC_W + 2) more in the mutant, so each
  // half of three groups carries 1 << (METRIC_W + 2) more and each window
  // sum 1 << (METRIC_W + 3). No sum wraps, so the order of the phases holds.
  localparam [HALF_W-1:0] HALF_OFFSET = 1 << (METRIC_W + 2);
  localparam [SUM_W-1:0] SUM_OFFSET = 1 << (METRIC_W + 3);
  localparam [METRIC_W+1:0] GROUP_LIMIT = 3 * ((1 << METRIC_W) - 1);
  localparam [METRIC_W+1:0] LAST_GROUP_LIMIT = 2 * ((1 << METRIC_W) - 1);
  localparam [HALF_W-1:0] HALF_LIMIT = HALF_TAPS * ((1 << METRIC_W) - 1);
  localparam [HALF_W-1:0] LAST_HALF_LIMIT = (TAPS - HALF_TAPS) * ((1 << METRIC_W) - 1);
  localparam [SUM_W-1:0] SUM_LIMIT = TAPS * ((1 << METRIC_W) - 1);

  wire [PHASES*SUM_W-1:0] gold_sum;
  wire [PHASES*SUM_W-1:0] gate_sum;
  wire gold_window_valid;
  wire gate_window_valid;

  nyk_cpr_bps_window gold (
      .clk         (clk),
      .rst         (rst),
      .beat_metric (beat_metric),
      .beat_valid  (beat_valid),
      .window      (window),
      .window_sum  (gold_sum),
      .window_valid(gold_window_valid)
  );

  nyk_cpr_bps_window_mutant gate (
      .clk         (clk),
      .rst         (rst),
      .beat_metric (beat_metric),
      .beat_valid  (beat_valid),
      .window      (window),
      .window_sum  (gate_sum),
      .window_valid(gate_window_valid)
  );

  // RESET FIRST
  reg reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (rst);

  // Cycles since reset, because the sum registers have no reset
  reg [2:0] settled = 3'd0;
  always @(posedge clk) begin
    if (rst) settled <= 3'd0;
    else if (settled != 3'd7) settled <= settled + 3'd1;
  end

  integer tap;
  integer index;

  // OUTPUTS AGREE
  // These are the assumptions of search_miter.sv on its inputs.
  always @(*) begin
    if (reset_seen) begin
      assert (gold_window_valid == gate_window_valid);
      if (gold_window_valid) assert (settled == 3'd7);
      for (index = 0; index < PHASES; index = index + 1) begin
        if (settled >= 3'd3) begin
          assert (gold_sum[index*SUM_W+:SUM_W] <= SUM_LIMIT);
          assert (gate_sum[index*SUM_W+:SUM_W] == gold_sum[index*SUM_W+:SUM_W] + SUM_OFFSET);
        end
      end
    end
  end

  // STATE AGREES
  always @(*) begin
    if (reset_seen) begin
      assert (gold.valid_line_reg == gate.valid_line_reg);
      assert (gold.group_valid_reg == gate.group_valid_reg);
      assert (gold.half_valid_reg == gate.half_valid_reg);
      assert (gold.window_valid == gate.window_valid);
      if (settled == 3'd0) begin
        assert (gold.valid_line_reg == 0);
        assert (!gold.group_valid_reg && !gold.half_valid_reg && !gold.window_valid);
      end
      // A valid beat moves down the line no faster than the count
      for (tap = 1; tap < TAPS; tap = tap + 1) begin
        if (gold.valid_line_reg[tap]) begin
          assert (gold.metric_line_reg[tap] == gate.metric_line_reg[tap]);
          assert (settled >= ((tap < 7) ? tap : 7));
        end
      end
      if (gold.group_valid_reg || gold.half_valid_reg || gold.window_valid) begin
        assert (settled == 3'd7);
      end

      // Sums from the beats after reset only
      for (index = 0; index < 6 * PHASES; index = index + 1) begin
        if (settled >= 3'd1) begin
          assert (gold.group_sum_reg[index] == gate.group_sum_reg[index]);
          assert (gold.group_sum_reg[index] <= ((index % 6 == 5) ? LAST_GROUP_LIMIT : GROUP_LIMIT));
        end
      end
      for (index = 0; index < 2 * PHASES; index = index + 1) begin
        if (settled >= 3'd2) begin
          assert (gold.half_sum_reg[index] <= ((index % 2 == 1) ? LAST_HALF_LIMIT : HALF_LIMIT));
          assert (gate.half_sum_reg[index] == gold.half_sum_reg[index] + HALF_OFFSET);
        end
      end
    end
  end

endmodule
