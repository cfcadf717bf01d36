// Delay line of beat metrics and the masked window sum of every test phase.
`include "nyk_defs.vh"

module nyk_cpr_bps_window #(
    parameter PHASES = `NYK_CPR_TEST_PHASES
) (
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire [PHASES*`NYK_CPR_BEAT_METRIC_W-1:0] beat_metric,  // held in c+12, phase b at 9b
    input  wire                                     beat_valid,   // held in c+12
    input  wire [            `NYK_CPR_WINDOW_W-1:0] window,       // read in c+20 for centre c
    output reg  [        PHASES*`NYK_CPR_SUM_W-1:0] window_sum,   // held in c+23, phase b at 14b
    output reg                                      window_valid  // centre beat's valid, c+23
);

  localparam TAPS = `NYK_CPR_WINDOW_TAPS;
  localparam CENTRE = `NYK_CPR_WINDOW_MAX;
  localparam WINDOW_W = `NYK_CPR_WINDOW_W;
  localparam METRIC_W = `NYK_CPR_BEAT_METRIC_W;
  localparam SUM_W = `NYK_CPR_SUM_W;
  localparam GROUP_TAPS = 3;
  localparam GROUPS = (TAPS + GROUP_TAPS - 1) / GROUP_TAPS;
  localparam HALF_GROUPS = GROUPS / 2;
  localparam GROUP_W = METRIC_W + 2;
  localparam HALF_W = GROUP_W + 2;

  integer tap;
  integer phase;
  integer group;
  integer member;
  integer half;

  // The tap lies within the window of half width limit
  function in_window;
    input [WINDOW_W-1:0] limit;
    input integer position;
    integer distance;
    begin
      distance  = (position < CENTRE) ? CENTRE - position : position - CENTRE;
      in_window = {{(32 - WINDOW_W) {1'b0}}, limit} >= distance;
    end
  endfunction

  // DELAY LINE
  // Tap t holds beat c+8-t in cycle c+20. Only the valid bits are reset, so
  // the metrics left from before a reset are masked out of every sum.
  reg [PHASES*METRIC_W-1:0] metric_line_reg[1:TAPS-1];
  reg [TAPS-1:1] valid_line_reg;

  always @(posedge clk) begin
    metric_line_reg[1] <= beat_metric;
    for (tap = 2; tap < TAPS; tap = tap + 1) begin
      metric_line_reg[tap] <= metric_line_reg[tap-1];
    end
  end

  always @(posedge clk) begin
    if (rst) valid_line_reg <= {(TAPS - 1) {1'b0}};
    else valid_line_reg <= {valid_line_reg[TAPS-2:1], beat_valid};
  end

  // WINDOW MASK
  wire [TAPS-1:0] tap_valid = {valid_line_reg, beat_valid};
  reg [TAPS-1:0] mask;
  reg [PHASES*METRIC_W-1:0] tap_metric[0:TAPS-1];

  always @(*) begin
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      mask[tap] = tap_valid[tap] && in_window(window, tap);
      tap_metric[tap] = (tap == 0) ? beat_metric : metric_line_reg[tap];
    end
  end

  // GROUP SUMS
  reg [GROUP_W-1:0] group_sum[0:PHASES*GROUPS-1];
  reg [GROUP_W-1:0] group_sum_reg[0:PHASES*GROUPS-1];

  always @(*) begin
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_sum[phase*GROUPS+group] = {GROUP_W{1'b0}};
        for (member = 0; member < GROUP_TAPS; member = member + 1) begin
          tap = group * GROUP_TAPS + member;
          if (tap < TAPS && mask[tap]) begin
            group_sum[phase*GROUPS+group] = group_sum[phase*GROUPS+group] +
                {{(GROUP_W - METRIC_W) {1'b0}}, tap_metric[tap][phase*METRIC_W+:METRIC_W]};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < PHASES * GROUPS; group = group + 1) begin
      group_sum_reg[group] <= group_sum[group];
    end
  end

  // HALF SUMS
  reg [HALF_W-1:0] half_sum[0:2*PHASES-1];
  reg [HALF_W-1:0] half_sum_reg[0:2*PHASES-1];

  always @(*) begin
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      for (half = 0; half < 2; half = half + 1) begin
        half_sum[2*phase+half] = {HALF_W{1'b0}};
        for (group = half * HALF_GROUPS; group < (half + 1) * HALF_GROUPS; group = group + 1) begin
          half_sum[2*phase+half] = half_sum[2*phase+half] +
              {{(HALF_W - GROUP_W) {1'b0}}, group_sum_reg[phase*GROUPS+group]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (half = 0; half < 2 * PHASES; half = half + 1) begin
      half_sum_reg[half] <= half_sum[half];
    end
  end

  // WINDOW SUMS
  always @(posedge clk) begin
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      window_sum[phase*SUM_W+:SUM_W] <= {{(SUM_W - HALF_W) {1'b0}}, half_sum_reg[2*phase]} +
          {{(SUM_W - HALF_W) {1'b0}}, half_sum_reg[2*phase+1]};
    end
  end

  // CENTRE VALID
  reg group_valid_reg;
  reg half_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      group_valid_reg <= 1'b0;
      half_valid_reg  <= 1'b0;
      window_valid    <= 1'b0;
    end else begin
      group_valid_reg <= valid_line_reg[CENTRE];
      half_valid_reg  <= group_valid_reg;
      window_valid    <= half_valid_reg;
    end
  end

endmodule
