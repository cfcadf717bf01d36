// Blind phase search of one polarization over sixteen test phases.
`include "nyk_defs.vh"

module nyk_cpr_bps #(
    parameter PHASES = `NYK_CPR_TEST_PHASES
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [  `NYK_CPR_PAIR_W-1:0] pair_data,      // held in c+6
    input  wire                         pair_valid,     // held in c+6
    input  wire [ `NYK_CPR_LEVEL_W-1:0] level,          // read in c+8
    input  wire [`NYK_CPR_WINDOW_W-1:0] window,         // read in c+20 for centre c
    output wire [ `NYK_CPR_INDEX_W-1:0] estimate,       // held in c+27
    output wire                         estimate_valid
);

  localparam TEST_PAIR_W = `NYK_CPR_TEST_PAIR_W;
  localparam METRIC_W = `NYK_CPR_BEAT_METRIC_W;
  localparam SUM_W = `NYK_CPR_SUM_W;
  localparam HALF = PHASES / 2;
  localparam METRIC_DELAY = `NYK_CPR_STAGE_METRIC - `NYK_CPR_STAGE_NCO;

  // ROTATION TABLE
  // C[k] = round(256 cos(2 pi k / 64)) and S[k] = round(256 sin(2 pi k / 64))
  function integer rotation_cosine;
    input integer entry;
    begin
      case (entry)
        0: rotation_cosine = 256;
        1: rotation_cosine = 255;
        2: rotation_cosine = 251;
        3: rotation_cosine = 245;
        4: rotation_cosine = 237;
        5: rotation_cosine = 226;
        6: rotation_cosine = 213;
        7: rotation_cosine = 198;
        8: rotation_cosine = 181;
        9: rotation_cosine = 162;
        10: rotation_cosine = 142;
        11: rotation_cosine = 121;
        12: rotation_cosine = 98;
        13: rotation_cosine = 74;
        14: rotation_cosine = 50;
        15: rotation_cosine = 25;
        default: rotation_cosine = 0;
      endcase
    end
  endfunction

  function integer rotation_sine;
    input integer entry;
    begin
      case (entry)
        0: rotation_sine = 0;
        1: rotation_sine = 25;
        2: rotation_sine = 50;
        3: rotation_sine = 74;
        4: rotation_sine = 98;
        5: rotation_sine = 121;
        6: rotation_sine = 142;
        7: rotation_sine = 162;
        8: rotation_sine = 181;
        9: rotation_sine = 198;
        10: rotation_sine = 213;
        11: rotation_sine = 226;
        12: rotation_sine = 237;
        13: rotation_sine = 245;
        14: rotation_sine = 251;
        15: rotation_sine = 255;
        default: rotation_sine = 0;
      endcase
    end
  endfunction

  // The table holds the angles of sixteen test phases a 64th of a turn
  // apart, so no other count is built.
  generate
    if (PHASES != 16) begin : g_phases_check
      nyk_cpr_bps_phases_must_be_16 u_phases_check ();
    end
  endgenerate

  // INPUT REGISTERS
  // The pair is registered before the products, and LEVEL is taken in its
  // own cycle and held for the decisions a cycle later.
  reg [ `NYK_CPR_PAIR_W-1:0] pair_reg;
  reg [`NYK_CPR_LEVEL_W-1:0] level_reg;

  always @(posedge clk) begin
    pair_reg  <= pair_data;
    level_reg <= level;
  end

  // TEST ROTATIONS
  // Test phases 8+k and 8-k share their four products. Phase 8 (k = 0) and
  // phase 0 (k = 8) have no mirror image.
  wire [PHASES*TEST_PAIR_W-1:0] rotated;

  genvar step;
  generate
    for (step = 0; step <= HALF; step = step + 1) begin : g_step
      if (step == 0) begin : g_centre
        nyk_cpr_bps_rotate #(
            .COSINE  (rotation_cosine(step)),
            .SINE    (rotation_sine(step)),
            .MIRRORED(0)
        ) u_rotate (
            .clk      (clk),
            .pair_data(pair_reg),
            .rotated  (rotated[HALF*TEST_PAIR_W+:TEST_PAIR_W])
        );
      end else if (step == HALF) begin : g_edge
        nyk_cpr_bps_rotate #(
            .COSINE  (rotation_cosine(step)),
            .SINE    (rotation_sine(step)),
            .MIRRORED(0)
        ) u_rotate (
            .clk      (clk),
            .pair_data(pair_reg),
            .rotated  (rotated[0+:TEST_PAIR_W])
        );
      end else begin : g_mirrored
        nyk_cpr_bps_rotate #(
            .COSINE  (rotation_cosine(step)),
            .SINE    (rotation_sine(step)),
            .MIRRORED(1)
        ) u_rotate (
            .clk(clk),
            .pair_data(pair_reg),
            .rotated({
              rotated[(HALF+step)*TEST_PAIR_W+:TEST_PAIR_W],
              rotated[(HALF-step)*TEST_PAIR_W+:TEST_PAIR_W]
            })
        );
      end
    end
  endgenerate

  // BEAT METRICS
  wire [PHASES*METRIC_W-1:0] beat_metric;

  genvar phase;
  generate
    for (phase = 0; phase < PHASES; phase = phase + 1) begin : g_phase
      nyk_cpr_bps_metric u_metric (
          .clk        (clk),
          .rotated    (rotated[phase*TEST_PAIR_W+:TEST_PAIR_W]),
          .level      (level_reg),
          .beat_metric(beat_metric[phase*METRIC_W+:METRIC_W])
      );
    end
  endgenerate

  reg [METRIC_DELAY-1:0] valid_line_reg;

  always @(posedge clk) begin
    if (rst) valid_line_reg <= {METRIC_DELAY{1'b0}};
    else valid_line_reg <= {valid_line_reg[METRIC_DELAY-2:0], pair_valid};
  end

  // WINDOW SUMS
  wire [PHASES*SUM_W-1:0] window_sum;
  wire                    window_valid;

  nyk_cpr_bps_window #(
      .PHASES(PHASES)
  ) u_window (
      .clk         (clk),
      .rst         (rst),
      .beat_metric (beat_metric),
      .beat_valid  (valid_line_reg[METRIC_DELAY-1]),
      .window      (window),
      .window_sum  (window_sum),
      .window_valid(window_valid)
  );

  // SMALLEST SUM
  nyk_cpr_bps_argmin #(
      .PHASES(PHASES)
  ) u_argmin (
      .clk           (clk),
      .rst           (rst),
      .window_sum    (window_sum),
      .window_valid  (window_valid),
      .estimate      (estimate),
      .estimate_valid(estimate_valid)
  );

endmodule
