// Window sums of the phase search against the masked sum of the delay line.
`include "nyk_defs.vh"

module nyk_cpr_window_checker #(
    parameter int PHASES = `NYK_CPR_TEST_PHASES
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [PHASES*`NYK_CPR_BEAT_METRIC_W-1:0] beat_metric,
    input logic                                     beat_valid,
    input logic [            `NYK_CPR_WINDOW_W-1:0] window,
    input logic [        PHASES*`NYK_CPR_SUM_W-1:0] window_sum,
    input logic                                     window_valid
);

  localparam int TAPS = `NYK_CPR_WINDOW_TAPS;
  localparam int CENTRE = `NYK_CPR_WINDOW_MAX;
  localparam int METRIC_W = `NYK_CPR_BEAT_METRIC_W;
  localparam int SUM_W = `NYK_CPR_SUM_W;
  localparam int TREE = 3;  // sum held in c+23 for the window read in c+20

  // DELAY LINE
  // Entry k holds the beat of k cycles ago. Reset clears the valids only.
  logic [PHASES*METRIC_W-1:0] metric_line[1:TAPS-1];
  logic [TAPS-1:1] valid_line;
  logic [TREE:0] known = '0;  // cycles since the first reset

  always_ff @(posedge clk) begin
    metric_line[1] <= beat_metric;
    for (int tap = 2; tap < TAPS; tap++) metric_line[tap] <= metric_line[tap-1];
    if (rst) begin
      valid_line <= '0;
      known <= {known[TREE-1:0], 1'b1};
    end else begin
      valid_line <= {valid_line[TAPS-2:1], beat_valid};
      known <= {known[TREE-1:0], known[0]};
    end
  end

  // MASKED SUM
  logic [PHASES*SUM_W-1:0] expect_sum;

  always_comb begin
    logic tap_valid;
    int   distance;
    expect_sum = '0;
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        tap_valid = (tap == 0) ? beat_valid : valid_line[tap];
        distance  = (tap < CENTRE) ? CENTRE - tap : tap - CENTRE;
        if (tap_valid && distance <= int'(window)) begin
          expect_sum[phase*SUM_W+:SUM_W] += SUM_W'((tap == 0) ?
              beat_metric[phase*METRIC_W+:METRIC_W] : metric_line[tap][phase*METRIC_W+:METRIC_W]);
        end
      end
    end
  end

  logic [TREE:1] centre_valid;

  always_ff @(posedge clk) begin
    if (rst) centre_valid <= '0;
    else centre_valid <= {centre_valid[TREE-1:1], valid_line[CENTRE]};
  end

  // known sits in the antecedent, where it is sampled, because the second
  // simulator reads a disable condition after the edge's updates.
  a_window_sum :
  assert property (@(posedge clk) known[TREE] |-> window_sum == $past(expect_sum, TREE))
  else
    $error("window sum %h, expected %h", $sampled(window_sum), $sampled($past(expect_sum, TREE)));

  a_window_valid :
  assert property (@(posedge clk) known[TREE] |-> window_valid == centre_valid[TREE])
  else $error("window valid is not the centre beat's valid");

endmodule
