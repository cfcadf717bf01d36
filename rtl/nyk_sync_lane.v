// Descrambling and column assembly of one frame, with its close record.
`include "nyk_defs.vh"

module nyk_sync_lane #(
    parameter LIFT  = `NYK_LIFT,
    parameter SEQ_W = 12
) (
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire                                     arm,
    input  wire                                     arm_granted,
    input  wire [                `NYK_BUF_ID_W-1:0] arm_buffer,
    input  wire [                        SEQ_W-1:0] arm_seq,
    input  wire                                     arm_fill,
    input  wire                                     arm_abort,
    input  wire                                     decide,
    input  wire [                  `NYK_RATE_W-1:0] decide_rate,
    input  wire                                     drop,
    input  wire                                     beat_valid,
    input  wire [               `NYK_LLR_BUS_W-1:0] beat_llr,
    input  wire [                        SEQ_W-1:0] beat_seq,
    input  wire [                  `NYK_TIME_W-1:0] beat_stamp,
    input  wire                                     beat_shaped,
    input  wire [           `NYK_SHAPE_PRIOR_W-1:0] beat_prior,
    output wire                                     column_valid,
    output wire                                     column_amplitude,
    output wire [                `NYK_BUF_ID_W-1:0] column_buffer,
    output wire [                   `NYK_COL_W-1:0] column_index,
    output wire [              LIFT*`NYK_LLR_W-1:0] column_llr,
    output wire [                         LIFT-1:0] column_hard,
    output wire [(LIFT-`NYK_LINE_W)*`NYK_LLR_W-1:0] column_stage,
    output wire                                     sign_valid,
    output wire                                     sign_busy,
    output wire [                `NYK_BUF_ID_W-1:0] sign_buffer,
    output wire [                   `NYK_COL_W-1:0] sign_index,
    output wire [              LIFT*`NYK_LLR_W-1:0] sign_llr,
    output reg                                      finish_valid,
    output reg                                      finish_close,
    output reg  [                `NYK_BUF_ID_W-1:0] finish_buffer,
    output reg  [                  `NYK_RATE_W-1:0] finish_rate,
    output reg                                      finish_fill,
    output reg  [                  `NYK_TIME_W-1:0] finish_stamp,
    input  wire                                     finish_taken
);

  localparam LANES = `NYK_LINE_W;
  localparam LLR_W = `NYK_LLR_W;
  localparam BEAT_W = `NYK_LLR_BUS_W;
  localparam COL_BEATS = LIFT / LANES;
  localparam COL_SHIFT = (COL_BEATS >= 16) ? 4 : (COL_BEATS >= 8) ? 3 : (COL_BEATS >= 4) ? 2 : 1;
  localparam STAGE_W = (COL_BEATS - 1) * BEAT_W;
  localparam COL_W = `NYK_COL_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam TIME_W = `NYK_TIME_W;
  localparam [SEQ_W-1:0] HEADER_BEATS = `NYK_HDR_BEATS;
  localparam [SEQ_W-1:0] BASE_COLS = `NYK_BASE_COLS;
  localparam [SEQ_W-1:0] CODE_BEATS = BASE_COLS << COL_SHIFT;
  localparam [COL_SHIFT-1:0] LAST_SLOT = {COL_SHIFT{1'b1}};
  localparam [COL_W-1:0] LAST_COLUMN = `NYK_BASE_COLS - 1;
  localparam [COL_W-1:0] FIRST_END_COLUMN = `NYK_CORE_COLS - 1;
  localparam END_COLUMNS = `NYK_EXT_MAX + 1;
  localparam END_W = 4;
  localparam [COL_W-RATE_W-1:0] RATE_PAD = 0;
  localparam BUF_W = `NYK_BUF_ID_W;

  // SHAPED ORDER
  localparam HALF_W = `NYK_SHAPE_HALF_W;
  localparam HALF_LLR_W = HALF_W * LLR_W;
  localparam HALVES = 2 * COL_BEATS - 1;  // staged halves of a stream column
  localparam HALF_STAGE_W = HALVES * HALF_LLR_W;
  localparam [SEQ_W-1:0] SHAPED_BEATS = `NYK_CORE_COLS << COL_SHIFT;
  localparam [COL_SHIFT:0] LAST_HALF = {(COL_SHIFT + 1) {1'b1}};
  localparam [COL_W-1:0] SIGN_FIRST_COLUMN = `NYK_SHAPE_INFO_COLS;
  localparam [LANES-1:0] AMPLITUDE_LANES = `NYK_SHAPE_AMPLITUDE_LANES;
  localparam PRIOR_W = `NYK_SHAPE_PRIOR_W;
  localparam SUM_W = LLR_W + 1;
  localparam signed [SUM_W-1:0] LLR_HIGH = (1 <<< (LLR_W - 1)) - 1;
  localparam signed [SUM_W-1:0] LLR_LOW = -LLR_HIGH;

  // FRAME STATE
  reg active_reg;
  reg [`NYK_BUF_ID_W-1:0] buffer_reg;
  reg [SEQ_W-1:0] start_seq_reg;
  reg fill_reg;
  reg decided_reg;
  reg [RATE_W-1:0] rate_reg;
  reg [COL_W-1:0] columns_done_reg;
  reg [TIME_W-1:0] end_stamp_reg[0:END_COLUMNS-1];  // stamps of columns 27..35
  reg shaped_reg;
  reg [PRIOR_W-1:0] prior_reg;
  reg [HALF_STAGE_W-1:0] stage_reg;  // standard beats or amplitude halves
  reg [HALF_STAGE_W-1:0] sign_stage_reg;
  reg [HALVES*HALF_W-1:0] amplitude_hard_reg;

  // BEAT POSITION
  wire [SEQ_W-1:0] position = beat_seq - start_seq_reg;
  wire [SEQ_W-1:0] code_position = position - HEADER_BEATS;
  wire in_code = (position >= HEADER_BEATS) && (code_position < CODE_BEATS);
  wire [COL_W-1:0] column = code_position[COL_SHIFT+:COL_W];
  wire [COL_SHIFT-1:0] slot = code_position[COL_SHIFT-1:0];
  wire [COL_W-1:0] column_limit = decided_reg ? FIRST_END_COLUMN + {RATE_PAD, rate_reg} : LAST_COLUMN;
  wire code_beat = active_reg && beat_valid && in_code;
  wire writing = code_beat && (column <= column_limit);
  // The setting of a frame is that of its header test beat, which is its
  // first code beat in the aligned stream. That beat already takes it.
  wire first_code = (position == HEADER_BEATS);
  wire frame_shaped = first_code ? (beat_shaped && !fill_reg) : shaped_reg;
  wire [PRIOR_W-1:0] frame_prior = first_code ? beat_prior : prior_reg;
  wire shaped_beat = frame_shaped && (code_position < SHAPED_BEATS);
  wire [COL_SHIFT:0] half = code_position[COL_SHIFT:0];
  wire [COL_W-1:0] amplitude_column = {1'b0, code_position[COL_SHIFT+1+:COL_W-1]};
  wire column_end = writing && (shaped_beat ? (half == LAST_HALF) : (slot == LAST_SLOT));

  // DESCRAMBLE
  wire [LANES-1:0] pn_bits;
  reg [BEAT_W-1:0] clear_llr;
  reg [LLR_W-1:0] llr;
  integer lane;

  nyk_scrambler u_scrambler (
      .clk    (clk),
      .rst    (rst),
      .load   (arm),
      .advance(code_beat),
      .pn_bits(pn_bits)
  );

  // Amplitude lanes of shaped beats are sent unscrambled and take the prior.
  wire [LANES-1:0] negate = shaped_beat ? (pn_bits & ~AMPLITUDE_LANES) : pn_bits;
  wire [PRIOR_W-1:0] prior_least = {1'b1, {(PRIOR_W - 1) {1'b0}}};
  wire signed [SUM_W-1:0] prior = (frame_prior == prior_least) ? LLR_LOW :
      {{(SUM_W - PRIOR_W) {frame_prior[PRIOR_W-1]}}, frame_prior};
  reg signed [SUM_W-1:0] prior_sum;
  reg [LANES-1:0] beat_hard;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      llr = beat_llr[lane*LLR_W+:LLR_W];
      beat_hard[lane] = llr[LLR_W-1] || (llr == {LLR_W{1'b0}});
      prior_sum = {llr[LLR_W-1], llr} + prior;
      if (negate[lane]) clear_llr[lane*LLR_W+:LLR_W] = ~llr + 1'b1;
      else if (shaped_beat && AMPLITUDE_LANES[lane]) begin
        if (prior_sum > LLR_HIGH) clear_llr[lane*LLR_W+:LLR_W] = LLR_HIGH[LLR_W-1:0];
        else if (prior_sum < LLR_LOW) clear_llr[lane*LLR_W+:LLR_W] = LLR_LOW[LLR_W-1:0];
        else clear_llr[lane*LLR_W+:LLR_W] = prior_sum[LLR_W-1:0];
      end else clear_llr[lane*LLR_W+:LLR_W] = llr;
    end
  end

  // STREAMS OF A SHAPED BEAT
  reg [HALF_LLR_W-1:0] amplitude_half;
  reg [HALF_LLR_W-1:0] sign_half;
  reg [HALF_W-1:0] amplitude_hard;

  always @(*) begin
    for (lane = 0; lane < HALF_W; lane = lane + 1) begin
      amplitude_half[lane*LLR_W+:LLR_W] = clear_llr[(2*lane+1)*LLR_W+:LLR_W];
      sign_half[lane*LLR_W+:LLR_W]      = clear_llr[2*lane*LLR_W+:LLR_W];
      amplitude_hard[lane]              = beat_hard[2*lane+1];
    end
  end

  // COLUMN STAGING
  integer part;

  always @(posedge clk) begin
    for (part = 0; part < COL_BEATS - 1; part = part + 1) begin
      if (writing && !shaped_beat && (slot == part[COL_SHIFT-1:0])) begin
        stage_reg[part*BEAT_W+:BEAT_W] <= clear_llr;
      end
    end
    for (part = 0; part < HALVES; part = part + 1) begin
      if (writing && shaped_beat && (half == part[COL_SHIFT:0])) begin
        stage_reg[part*HALF_LLR_W+:HALF_LLR_W] <= amplitude_half;
        sign_stage_reg[part*HALF_LLR_W+:HALF_LLR_W] <= sign_half;
        amplitude_hard_reg[part*HALF_W+:HALF_W] <= amplitude_hard;
      end
    end
  end

  // A standard column ends with a full beat, an amplitude column with a half
  // beat above its last staged half.
  assign column_valid = column_end;
  assign column_amplitude = shaped_beat;
  assign column_buffer = buffer_reg;
  assign column_index = shaped_beat ? amplitude_column : column;
  assign column_stage = stage_reg[STAGE_W-1:0];
  assign column_llr = shaped_beat ? {amplitude_half, stage_reg} : {clear_llr, stage_reg[STAGE_W-1:0]};
  assign column_hard = {amplitude_hard, amplitude_hard_reg};

  // SIGN COLUMN
  // The sign column that ends with an amplitude column is written two cycles
  // later, when any column of the other lane ending on the same beat has gone.
  // Its first and last halves are kept, because the next sign column has
  // overwritten the first staged half by then.
  reg [1:0] sign_wait_reg;
  reg [BUF_W-1:0] sign_buffer_reg;
  reg [COL_W-1:0] sign_index_reg;
  reg [HALF_LLR_W-1:0] sign_first_reg;
  reg [HALF_LLR_W-1:0] sign_last_reg;

  always @(posedge clk) begin
    if (rst) sign_wait_reg <= 2'b00;
    else sign_wait_reg <= {sign_wait_reg[0], column_end && shaped_beat};
  end

  always @(posedge clk) begin
    if (column_end && shaped_beat) begin
      sign_buffer_reg <= buffer_reg;
      sign_index_reg  <= SIGN_FIRST_COLUMN + amplitude_column;
      sign_first_reg  <= sign_stage_reg[HALF_LLR_W-1:0];
      sign_last_reg   <= sign_half;
    end
  end

  assign sign_valid = sign_wait_reg[1];
  assign sign_busy = |sign_wait_reg;
  assign sign_buffer = sign_buffer_reg;
  assign sign_index = sign_index_reg;
  assign sign_llr = {sign_last_reg, sign_stage_reg[HALF_STAGE_W-1:HALF_LLR_W], sign_first_reg};

  // COLUMN COUNT AND END STAMPS
  wire [END_W-1:0] end_column = column[END_W-1:0] - FIRST_END_COLUMN[END_W-1:0];

  always @(posedge clk) begin
    if (column_end && (column >= FIRST_END_COLUMN)) begin
      end_stamp_reg[end_column] <= beat_stamp;
    end
  end

  reg [TIME_W-1:0] end_stamp;
  integer end_index;

  always @(*) begin
    end_stamp = end_stamp_reg[END_COLUMNS-1];
    for (end_index = 0; end_index < END_COLUMNS - 1; end_index = end_index + 1) begin
      if (rate_reg == end_index[RATE_W-1:0]) end_stamp = end_stamp_reg[end_index];
    end
  end

  // FRAME CONTROL
  wire complete = active_reg && decided_reg &&
      (columns_done_reg > FIRST_END_COLUMN + {RATE_PAD, rate_reg});

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      buffer_reg <= {`NYK_BUF_ID_W{1'b0}};
      start_seq_reg <= {SEQ_W{1'b0}};
      fill_reg <= 1'b0;
      shaped_reg <= 1'b0;
      prior_reg <= {PRIOR_W{1'b0}};
      decided_reg <= 1'b0;
      rate_reg <= {RATE_W{1'b0}};
      columns_done_reg <= {COL_W{1'b0}};
      finish_valid <= 1'b0;
      finish_close <= 1'b0;
      finish_buffer <= {`NYK_BUF_ID_W{1'b0}};
      finish_rate <= {RATE_W{1'b0}};
      finish_fill <= 1'b0;
      finish_stamp <= {TIME_W{1'b0}};
    end else begin
      if (finish_taken) finish_valid <= 1'b0;

      if (column_end) columns_done_reg <= column + 1'b1;

      if (active_reg && beat_valid && first_code) begin
        shaped_reg <= beat_shaped && !fill_reg;
        prior_reg  <= beat_prior;
      end

      if (decide && active_reg) begin
        decided_reg <= 1'b1;
        rate_reg <= decide_rate;
      end

      // close once the last column of the rate has gone out
      if (complete) begin
        active_reg <= 1'b0;
        finish_valid <= 1'b1;
        finish_close <= 1'b1;
        finish_buffer <= buffer_reg;
        finish_rate <= rate_reg;
        finish_fill <= fill_reg;
        finish_stamp <= end_stamp;
      end

      if (drop && active_reg) begin
        active_reg <= 1'b0;
        finish_valid <= 1'b1;
        finish_close <= 1'b0;
        finish_buffer <= buffer_reg;
      end

      if (arm && arm_abort) begin
        if (arm_granted) begin
          finish_valid  <= 1'b1;
          finish_close  <= 1'b0;
          finish_buffer <= arm_buffer;
        end
      end else if (arm) begin
        active_reg <= arm_granted;
        buffer_reg <= arm_buffer;
        start_seq_reg <= arm_seq;
        fill_reg <= arm_fill;
        decided_reg <= 1'b0;
        columns_done_reg <= {COL_W{1'b0}};
      end
    end
  end

endmodule
