// Phase unwrap, quadrant corrections and the frequency loop.
`include "nyk_defs.vh"

module nyk_cpr_phase (
    input  wire                        clk,
    input  wire                        rst,
    // Estimates of both polarizations
    input  wire [`NYK_CPR_INDEX_W-1:0] estimate_x,
    input  wire [`NYK_CPR_INDEX_W-1:0] estimate_y,
    input  wire                        estimate_valid,
    // Corrections from the frame tracker
    input  wire                        correction_valid,
    input  wire [ `NYK_CPR_QUAD_W-1:0] correction_x,
    input  wire [ `NYK_CPR_QUAD_W-1:0] correction_y,
    // Settings
    input  wire                        loop_enable,
    input  wire [ `NYK_CPR_GAIN_W-1:0] loop_gain,
    input  wire                        frequency_write,
    input  wire [ `NYK_CPR_FREQ_W-1:0] frequency_write_data,
    // Outputs
    output wire [`NYK_CPR_PHASE_W-1:0] phase_x,
    output wire [`NYK_CPR_PHASE_W-1:0] phase_y,
    output wire [ `NYK_CPR_QUAD_W-1:0] quadrant_x,
    output wire [ `NYK_CPR_QUAD_W-1:0] quadrant_y,
    output wire [ `NYK_CPR_FREQ_W-1:0] frequency
);

  localparam PHASE_W = `NYK_CPR_PHASE_W;
  localparam INDEX_W = `NYK_CPR_INDEX_W;
  localparam COUNT_W = PHASE_W - INDEX_W;  // quadrant count above the estimate
  localparam FREQ_W = `NYK_CPR_FREQ_W;
  localparam LOOP_COUNT_W = `NYK_CPR_LOOP_COUNT_W;
  localparam ERROR_W = PHASE_W + 1;  // sum of two wrapped differences
  localparam ERROR_SHIFT = 8;
  localparam STEP_W = ERROR_W + ERROR_SHIFT;
  localparam SUM_W = STEP_W + 1;
  localparam signed [INDEX_W:0] HALF_QUADRANT = `NYK_CPR_TEST_PHASES / 2;
  localparam [LOOP_COUNT_W-1:0] LAST_COUNT = {LOOP_COUNT_W{1'b1}};  // interval of 2^LOOP_COUNT_W
  localparam signed [SUM_W-1:0] FREQ_MAX = (1 << (FREQ_W - 1)) - 1;
  localparam signed [SUM_W-1:0] FREQ_MIN = -(1 << (FREQ_W - 1));

  // UNWRAP STEP
  function [PHASE_W-1:0] unwrap;
    input [PHASE_W-1:0] phase;
    input [INDEX_W-1:0] estimate;
    reg signed [INDEX_W:0] jump;
    reg [COUNT_W-1:0] count;
    begin
      jump  = $signed({1'b0, estimate}) - $signed({1'b0, phase[INDEX_W-1:0]});
      count = phase[PHASE_W-1:INDEX_W];
      if (jump > HALF_QUADRANT) count = count - 1'b1;
      else if (jump < -HALF_QUADRANT) count = count + 1'b1;
      unwrap = {count, estimate};
    end
  endfunction

  // UNWRAP (beat held in c+27, P held from c+28)
  reg                     started_reg;
  reg  [     PHASE_W-1:0] phase_x_reg;
  reg  [     PHASE_W-1:0] phase_y_reg;
  reg  [LOOP_COUNT_W-1:0] count_reg;
  reg                     reference_load_reg;
  reg                     close_reg;

  wire                    beat_close = estimate_valid && started_reg && (count_reg == LAST_COUNT);

  always @(posedge clk) begin
    if (rst) begin
      started_reg        <= 1'b0;
      phase_x_reg        <= {PHASE_W{1'b0}};
      phase_y_reg        <= {PHASE_W{1'b0}};
      count_reg          <= {LOOP_COUNT_W{1'b0}};
      reference_load_reg <= 1'b0;
      close_reg          <= 1'b0;
    end else begin
      reference_load_reg <= estimate_valid && (!started_reg || beat_close);
      close_reg          <= beat_close;
      if (estimate_valid) begin
        started_reg <= 1'b1;
        if (started_reg) begin
          phase_x_reg <= unwrap(phase_x_reg, estimate_x);
          phase_y_reg <= unwrap(phase_y_reg, estimate_y);
          count_reg   <= count_reg + 1'b1;
        end else begin
          phase_x_reg <= {{COUNT_W{1'b0}}, estimate_x};
          phase_y_reg <= {{COUNT_W{1'b0}}, estimate_y};
          count_reg   <= {LOOP_COUNT_W{1'b0}};
        end
      end
    end
  end

  // QUADRANT CORRECTIONS
  reg [`NYK_CPR_QUAD_W-1:0] quadrant_x_reg;
  reg [`NYK_CPR_QUAD_W-1:0] quadrant_y_reg;

  always @(posedge clk) begin
    if (rst) begin
      quadrant_x_reg <= {`NYK_CPR_QUAD_W{1'b0}};
      quadrant_y_reg <= {`NYK_CPR_QUAD_W{1'b0}};
    end else if (correction_valid) begin
      quadrant_x_reg <= quadrant_x_reg + correction_x;
      quadrant_y_reg <= quadrant_y_reg + correction_y;
    end
  end

  // FREQUENCY DETECTOR (c+28)
  // The references take the P held in c+28, after this cycle's difference.
  reg [PHASE_W-1:0] reference_x_reg;
  reg [PHASE_W-1:0] reference_y_reg;
  reg [ERROR_W-1:0] error_reg;
  reg error_apply_reg;
  reg [`NYK_CPR_GAIN_W-1:0] gain_reg;

  wire [PHASE_W-1:0] difference_x = phase_x_reg - reference_x_reg;
  wire [PHASE_W-1:0] difference_y = phase_y_reg - reference_y_reg;
  wire [ERROR_W-1:0] error = {difference_x[PHASE_W-1], difference_x} +
      {difference_y[PHASE_W-1], difference_y};

  always @(posedge clk) begin
    if (rst) begin
      reference_x_reg <= {PHASE_W{1'b0}};
      reference_y_reg <= {PHASE_W{1'b0}};
      error_reg       <= {ERROR_W{1'b0}};
      error_apply_reg <= 1'b0;
      gain_reg        <= {`NYK_CPR_GAIN_W{1'b0}};
    end else begin
      if (reference_load_reg) begin
        reference_x_reg <= phase_x_reg;
        reference_y_reg <= phase_y_reg;
      end
      error_reg       <= error;
      error_apply_reg <= close_reg && loop_enable;
      gain_reg        <= loop_gain;
    end
  end

  // LOOP STEP (c+29)
  reg  [STEP_W-1:0] step_reg;
  reg               step_apply_reg;

  wire [STEP_W-1:0] step = $signed({error_reg, {ERROR_SHIFT{1'b0}}}) >>> gain_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg       <= {STEP_W{1'b0}};
      step_apply_reg <= 1'b0;
    end else begin
      step_reg       <= step;
      step_apply_reg <= error_apply_reg;
    end
  end

  // FREQUENCY WORD (c+30, held from c+31)
  // A FREQUENCY write in the same cycle wins over the loop.
  reg [FREQ_W-1:0] frequency_reg;
  reg [FREQ_W-1:0] frequency_next;

  wire signed [SUM_W-1:0] frequency_sum = $signed(
      {{(SUM_W - FREQ_W) {frequency_reg[FREQ_W-1]}}, frequency_reg}
  ) - $signed(
      {step_reg[STEP_W-1], step_reg}
  );

  always @(*) begin
    if (frequency_sum > FREQ_MAX) frequency_next = FREQ_MAX[FREQ_W-1:0];
    else if (frequency_sum < FREQ_MIN) frequency_next = FREQ_MIN[FREQ_W-1:0];
    else frequency_next = frequency_sum[FREQ_W-1:0];
  end

  always @(posedge clk) begin
    if (rst) frequency_reg <= {FREQ_W{1'b0}};
    else if (frequency_write) frequency_reg <= frequency_write_data;
    else if (step_apply_reg) frequency_reg <= frequency_next;
  end

  assign phase_x    = phase_x_reg;
  assign phase_y    = phase_y_reg;
  assign quadrant_x = quadrant_x_reg;
  assign quadrant_y = quadrant_y_reg;
  assign frequency  = frequency_reg;

endmodule
