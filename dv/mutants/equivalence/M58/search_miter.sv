// Two copies of the search for the smallest window sum, one fed with every sum 4096 higher.
`include "nyk_defs.vh"

module nyk_cpr_bps_argmin_miter (
    input wire                                            clk,
    input wire                                            rst,
    input wire [`NYK_CPR_TEST_PHASES*`NYK_CPR_SUM_W-1:0] gold_sum,
    input wire [`NYK_CPR_TEST_PHASES*`NYK_CPR_SUM_W-1:0] gate_sum,
    input wire                                            window_valid
);

  localparam PHASES = `NYK_CPR_TEST_PHASES;
  localparam METRIC_W = `NYK_CPR_BEAT_METRIC_W;
  localparam SUM_W = `NYK_CPR_SUM_W;
  localparam TAPS = `NYK_CPR_WINDOW_TAPS;
  localparam [SUM_W-1:0] SUM_OFFSET = 1 << (METRIC_W + 3);
  localparam [SUM_W-1:0] SUM_LIMIT = TAPS * ((1 << METRIC_W) - 1);

  wire [`NYK_CPR_INDEX_W-1:0] gold_estimate;
  wire [`NYK_CPR_INDEX_W-1:0] gate_estimate;
  wire gold_estimate_valid;
  wire gate_estimate_valid;

  nyk_cpr_bps_argmin gold_argmin (
      .clk           (clk),
      .rst           (rst),
      .window_sum    (gold_sum),
      .window_valid  (window_valid),
      .estimate      (gold_estimate),
      .estimate_valid(gold_estimate_valid)
  );

  nyk_cpr_bps_argmin gate_argmin (
      .clk           (clk),
      .rst           (rst),
      .window_sum    (gate_sum),
      .window_valid  (window_valid),
      .estimate      (gate_estimate),
      .estimate_valid(gate_estimate_valid)
  );

  // RESET FIRST
  reg reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (rst);

  // Cycles since reset, counted as in window_miter.sv
  reg [2:0] settled = 3'd0;
  always @(posedge clk) begin
    if (rst) settled <= 3'd0;
    else if (settled != 3'd7) settled <= settled + 3'd1;
  end

  integer index;
  integer node;

  // INPUTS AS PROVED BY THE WINDOW MITER
  always @(*) begin
    if (reset_seen) begin
      if (window_valid) assume (settled == 3'd7);
      for (index = 0; index < PHASES; index = index + 1) begin
        if (settled >= 3'd3) begin
          assume (gold_sum[index*SUM_W+:SUM_W] <= SUM_LIMIT);
          assume (gate_sum[index*SUM_W+:SUM_W] == gold_sum[index*SUM_W+:SUM_W] + SUM_OFFSET);
        end
      end
    end
  end

  // OUTPUTS AGREE
  always @(*) begin
    if (reset_seen) begin
      assert (gold_estimate_valid == gate_estimate_valid);
      if (settled != 3'd7) assert (!gold_estimate_valid);
      else assert (gold_estimate == gate_estimate);
    end
  end

  // STATE AGREES
  always @(*) begin
    if (reset_seen) begin
      assert (gold_argmin.valid_line_reg == gate_argmin.valid_line_reg);
      if (settled == 3'd0) assert (gold_argmin.valid_line_reg == 0);
      if (gold_argmin.valid_line_reg != 0) assert (settled == 3'd7);
      for (node = 1; node < PHASES; node = node + 1) begin
        if ((node >= 8 && settled >= 3'd4) || (node >= 4 && settled >= 3'd5) ||
            (node >= 2 && settled >= 3'd6) || settled == 3'd7) begin
          assert (gold_argmin.node_sum_reg[node] <= SUM_LIMIT);
          assert (gate_argmin.node_sum_reg[node] == gold_argmin.node_sum_reg[node] + SUM_OFFSET);
          assert (gold_argmin.node_index_reg[node] == gate_argmin.node_index_reg[node]);
        end
      end
    end
  end

endmodule
