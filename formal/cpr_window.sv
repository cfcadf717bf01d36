// Window sums of the phase search against a masked sum of the wrapper's own delay line.
`include "nyk_defs.vh"

module nyk_cpr_window_formal #(
    parameter PHASES = 2
) (
    input wire                                     clk,
    input wire                                     rst,
    input wire [PHASES*`NYK_CPR_BEAT_METRIC_W-1:0] beat_metric,
    input wire                                     beat_valid,
    input wire [            `NYK_CPR_WINDOW_W-1:0] window
);

  localparam TAPS = `NYK_CPR_WINDOW_TAPS;
  localparam CENTRE = `NYK_CPR_WINDOW_MAX;
  localparam METRIC_W = `NYK_CPR_BEAT_METRIC_W;
  localparam SUM_W = `NYK_CPR_SUM_W;
  localparam TREE = 3;  // window sum held in c+23 for the window read in c+20

  wire [PHASES*SUM_W-1:0] window_sum;
  wire                    window_valid;

  nyk_cpr_bps_window #(
      .PHASES(PHASES)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .beat_metric (beat_metric),
      .beat_valid  (beat_valid),
      .window      (window),
      .window_sum  (window_sum),
      .window_valid(window_valid)
  );

  integer tap;
  integer phase;
  integer stage;

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // DELAY LINE
  // Entry k holds the beat of k cycles ago, and entry 0 the beat of this
  // cycle. Reset clears the valids only.
  reg [PHASES*METRIC_W-1:0] metric_line[1:TAPS-1];
  reg [TAPS-1:1] valid_line;

  always @(posedge clk) begin
    metric_line[1] <= beat_metric;
    for (tap = 2; tap < TAPS; tap = tap + 1) metric_line[tap] <= metric_line[tap-1];
    if (rst) valid_line <= {(TAPS - 1) {1'b0}};
    else valid_line <= {valid_line[TAPS-2:1], beat_valid};
  end

  // MASKED SUM
  // A beat counts when it is valid and at most W beats from the centre. The
  // taps are added in threes and then in two halves. No partial sum can
  // overflow, so the order leaves the sum unchanged, and it lets the solver
  // match the unit's adder tree.
  localparam GROUP_TAPS = 3;
  localparam GROUPS = (TAPS + GROUP_TAPS - 1) / GROUP_TAPS;

  reg     [   SUM_W-1:0] expect_sum [0:PHASES-1];
  reg     [   SUM_W-1:0] group_sum;
  reg     [   SUM_W-1:0] half_sum;
  reg                    tap_valid;
  reg     [METRIC_W-1:0] tap_metric;
  integer                distance;
  integer                group;
  integer                member;

  always @(*) begin
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      expect_sum[phase] = {SUM_W{1'b0}};
      half_sum = {SUM_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_sum = {SUM_W{1'b0}};
        for (member = 0; member < GROUP_TAPS; member = member + 1) begin
          tap = group * GROUP_TAPS + member;
          if (tap < TAPS) begin
            tap_valid = (tap == 0) ? beat_valid : valid_line[tap];
            tap_metric = (tap == 0) ? beat_metric[phase*METRIC_W+:METRIC_W] :
                metric_line[tap][phase*METRIC_W+:METRIC_W];
            distance = (tap < CENTRE) ? CENTRE - tap : tap - CENTRE;
            if (tap_valid && distance <= {28'd0, window}) group_sum = group_sum + tap_metric;
          end
        end
        half_sum = half_sum + group_sum;
        if (group == GROUPS / 2 - 1 || group == GROUPS - 1) begin
          expect_sum[phase] = expect_sum[phase] + half_sum;
          half_sum = {SUM_W{1'b0}};
        end
      end
    end
  end

  // The wrapper's taps start with the unit's, so only the sums from the first
  // cycle are unknown.
  reg [SUM_W-1:0] expect_delay[1:TREE][0:PHASES-1];
  reg [TREE:1]    known_delay = {TREE{1'b0}};
  reg [TREE:1]    valid_delay;

  always @(posedge clk) begin
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      expect_delay[1][phase] <= expect_sum[phase];
      for (stage = 2; stage <= TREE; stage = stage + 1)
      expect_delay[stage][phase] <= expect_delay[stage-1][phase];
    end
    known_delay <= {known_delay[TREE-1:1], started};
    valid_delay <= rst ? {TREE{1'b0}} : {valid_delay[TREE-1:1], valid_line[CENTRE]};
  end

  // WINDOW SUMS
  always @(*) begin
    if (started && known_delay[TREE]) begin
      for (phase = 0; phase < PHASES; phase = phase + 1)
      assert (window_sum[phase*SUM_W+:SUM_W] == expect_delay[TREE][phase]);
    end
    if (started && known_delay[TREE]) assert (window_valid == valid_delay[TREE]);
  end

  // INDUCTION STRENGTHENING
  always @(*) begin
    if (started) begin
      assert (dut.valid_line_reg == valid_line);
      for (tap = 1; tap < TAPS; tap = tap + 1) begin
        if (valid_line[tap]) assert (dut.metric_line_reg[tap] == metric_line[tap]);
      end
    end
  end

endmodule
