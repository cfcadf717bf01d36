// Rotation of the oscillator output by the unwrapped phase and quadrant correction.
`include "nyk_defs.vh"

module nyk_cpr_rotate (
    input  wire                           clk,
    input  wire                           rst,
    // Oscillator output
    input  wire [`NYK_CPR_NCO_BEAT_W-1:0] nco_data,
    input  wire                           nco_valid,
    input  wire                           nco_enable,
    // Phase and corrections
    input  wire [   `NYK_CPR_PHASE_W-1:0] phase_x,
    input  wire [   `NYK_CPR_PHASE_W-1:0] phase_y,
    input  wire [    `NYK_CPR_QUAD_W-1:0] quadrant_x,
    input  wire [    `NYK_CPR_QUAD_W-1:0] quadrant_y,
    // Tracker decisions
    input  wire                           decision_valid,
    input  wire [    `NYK_CPR_QUAD_W-1:0] fix_x,
    input  wire [    `NYK_CPR_QUAD_W-1:0] fix_y,
    input  wire [     `NYK_CPR_AGE_W-1:0] header_age,
    input  wire                           header_slot,
    input  wire                           mark_header,
    input  wire                           mark_slip_x,
    input  wire                           mark_slip_y,
    input  wire                           acquired_set,
    input  wire                           acquired_clear,
    // Rotated symbols to the tracker
    output wire [    `NYK_CPR_BEAT_W-1:0] rot_data,
    output wire                           rot_valid,
    // Block output
    output wire [    `NYK_CPR_BEAT_W-1:0] m_sym_data,
    output wire                           m_sym_valid,
    output wire [    `NYK_CPR_USER_W-1:0] m_sym_user
);

  localparam SLOTS = `NYK_CPR_SLOTS;
  localparam SYM_W = `NYK_CPR_SYM_W;
  localparam SLOT_W = `NYK_CPR_SLOT_W;
  localparam BEAT_W = `NYK_CPR_BEAT_W;
  localparam NCO_W = `NYK_CPR_NCO_W;
  localparam NCO_SLOT_W = `NYK_CPR_NCO_SLOT_W;
  localparam NCO_BEAT_W = `NYK_CPR_NCO_BEAT_W;
  localparam PHASE_W = `NYK_CPR_PHASE_W;
  localparam ANGLE_W = `NYK_CPR_ANGLE_W;
  localparam FINE_W = `NYK_CPR_INDEX_W;
  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam ROT_W = `NYK_CPR_ROT_W;
  localparam FRACTION_W = ROT_W - 1;  // the table's 256 stands for one
  localparam PRODUCT_W = NCO_W + ROT_W + 1;
  localparam SUM_W = PRODUCT_W + 1;
  localparam LOW_W = 4;  // table bits of the low partial product
  localparam HIGH_W = ROT_W - LOW_W;
  localparam HIGH_PRODUCT_W = NCO_W + HIGH_W + 1;
  localparam LOW_PRODUCT_W = NCO_W + LOW_W + 1;
  localparam SCALED_W = SUM_W - FRACTION_W;
  localparam FIRST_DELAY = `NYK_CPR_STAGE_NCO + 1;
  localparam LAST_DELAY = `NYK_CPR_STAGE_PHASE;
  localparam DELAY_RING = LAST_DELAY - FIRST_DELAY;  // one less than the delay, for the read register
  localparam DELAY_W = NCO_BEAT_W + 1;  // enable and the beat
  localparam [SUM_W-1:0] ROUNDING = 1 << (FRACTION_W - 1);
  localparam [ANGLE_W-1:0] ANGLE_OFFSET = 6'd56;  // -8 modulo 64
  localparam signed [SCALED_W-1:0] SCALED_MAX = `NYK_CPR_SYM_MAX;
  localparam signed [SCALED_W-1:0] SCALED_MIN = -`NYK_CPR_SYM_MAX;
  localparam [SYM_W-1:0] SYM_MAX = `NYK_CPR_SYM_MAX;
  localparam [SYM_W-1:0] SYM_MIN = SCALED_MIN[SYM_W-1:0];

  // Fine rotation table: round(256 cos(2 pi k / 64)) and round(256 sin(2 pi k / 64))
  function [2*ROT_W-1:0] fine_rotation;
    input [FINE_W-1:0] index;
    begin
      case (index)
        4'd0: fine_rotation = {9'd256, 9'd0};
        4'd1: fine_rotation = {9'd255, 9'd25};
        4'd2: fine_rotation = {9'd251, 9'd50};
        4'd3: fine_rotation = {9'd245, 9'd74};
        4'd4: fine_rotation = {9'd237, 9'd98};
        4'd5: fine_rotation = {9'd226, 9'd121};
        4'd6: fine_rotation = {9'd213, 9'd142};
        4'd7: fine_rotation = {9'd198, 9'd162};
        4'd8: fine_rotation = {9'd181, 9'd181};
        4'd9: fine_rotation = {9'd162, 9'd198};
        4'd10: fine_rotation = {9'd142, 9'd213};
        4'd11: fine_rotation = {9'd121, 9'd226};
        4'd12: fine_rotation = {9'd98, 9'd237};
        4'd13: fine_rotation = {9'd74, 9'd245};
        4'd14: fine_rotation = {9'd50, 9'd251};
        default: fine_rotation = {9'd25, 9'd255};
      endcase
    end
  endfunction

  // Product from its two partial products
  function signed [SUM_W-1:0] whole_product;
    input [HIGH_PRODUCT_W-1:0] high;
    input [LOW_PRODUCT_W-1:0] low;
    begin
      whole_product = {{(SUM_W - HIGH_PRODUCT_W - LOW_W) {high[HIGH_PRODUCT_W-1]}}, high, {LOW_W{1'b0}}} +
          {{(SUM_W - LOW_PRODUCT_W) {low[LOW_PRODUCT_W-1]}}, low};
    end
  endfunction

  // Only the fine index and the quadrant of P take part in the rotation.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  wire unused_phase = &{1'b0, phase_x[PHASE_W-1:ANGLE_W], phase_y[PHASE_W-1:ANGLE_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // DELAY TO THE PHASE ESTIMATE
  // The beat waits in a ring written in place with a registered read, because
  // a shift line needs hold buffers on every stage. The entry at the pointer
  // is read in the cycle before it is overwritten, so the ring holds one beat
  // less than the delay. Only the valid, which is reset, is shifted.
  reg delay_valid_reg[FIRST_DELAY:LAST_DELAY];
  reg [DELAY_RING-1:0] delay_pointer_reg;  // one-hot
  reg [DELAY_W-1:0] delay_ring_reg[0:DELAY_RING-1];
  reg [DELAY_W-1:0] delay_word;
  reg [DELAY_W-1:0] delay_reg;
  integer stage;
  integer entry;

  always @(posedge clk) begin
    if (rst) begin
      for (stage = FIRST_DELAY; stage <= LAST_DELAY; stage = stage + 1) begin
        delay_valid_reg[stage] <= 1'b0;
      end
    end else begin
      delay_valid_reg[FIRST_DELAY] <= nco_valid;
      for (stage = FIRST_DELAY + 1; stage <= LAST_DELAY; stage = stage + 1) begin
        delay_valid_reg[stage] <= delay_valid_reg[stage-1];
      end
    end
  end

  always @(*) begin
    delay_word = {DELAY_W{1'b0}};
    for (entry = 0; entry < DELAY_RING; entry = entry + 1) begin
      delay_word = delay_word | ({DELAY_W{delay_pointer_reg[entry]}} & delay_ring_reg[entry]);
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DELAY_RING; entry = entry + 1) begin
      if (delay_pointer_reg[entry]) delay_ring_reg[entry] <= {nco_enable, nco_data};
    end
    delay_reg <= delay_word;
  end

  always @(posedge clk) begin
    if (rst) delay_pointer_reg <= {{(DELAY_RING - 1) {1'b0}}, 1'b1};
    else delay_pointer_reg <= {delay_pointer_reg[DELAY_RING-2:0], delay_pointer_reg[DELAY_RING-1]};
  end

  wire estimate_valid = delay_valid_reg[LAST_DELAY];
  wire estimate_enable = delay_reg[NCO_BEAT_W];
  wire [NCO_BEAT_W-1:0] estimate_data = delay_reg[NCO_BEAT_W-1:0];

  // ANGLE AND TABLE LOOKUP
  // The angle and its table entry are formed in one cycle, which leaves a
  // cycle for the products to be split in two.
  wire [ANGLE_W-1:0] sum_angle_x = phase_x[ANGLE_W-1:0] + {quadrant_x, {FINE_W{1'b0}}} + ANGLE_OFFSET;
  wire [ANGLE_W-1:0] sum_angle_y = phase_y[ANGLE_W-1:0] + {quadrant_y, {FINE_W{1'b0}}} + ANGLE_OFFSET;
  wire [ANGLE_W-1:0] angle_x = estimate_enable ? sum_angle_x : {ANGLE_W{1'b0}};
  wire [ANGLE_W-1:0] angle_y = estimate_enable ? sum_angle_y : {ANGLE_W{1'b0}};

  reg [NCO_BEAT_W-1:0] lookup_data_reg;
  reg lookup_valid_reg;
  reg lookup_enable_reg;
  reg [2*ROT_W-1:0] lookup_x_reg;
  reg [2*ROT_W-1:0] lookup_y_reg;
  reg [QUAD_W-1:0] lookup_turn_x_reg;
  reg [QUAD_W-1:0] lookup_turn_y_reg;

  always @(posedge clk) begin
    if (rst) lookup_valid_reg <= 1'b0;
    else lookup_valid_reg <= estimate_valid;
    lookup_data_reg   <= estimate_data;
    lookup_enable_reg <= estimate_enable;
    lookup_x_reg      <= fine_rotation(angle_x[FINE_W-1:0]);
    lookup_y_reg      <= fine_rotation(angle_y[FINE_W-1:0]);
    lookup_turn_x_reg <= angle_x[ANGLE_W-1:FINE_W];
    lookup_turn_y_reg <= angle_y[ANGLE_W-1:FINE_W];
  end

  // CONTROL ALONG THE ARITHMETIC
  reg partial_valid_reg;
  reg partial_enable_reg;
  reg [QUAD_W-1:0] partial_turn_x_reg;
  reg [QUAD_W-1:0] partial_turn_y_reg;
  reg sum_valid_reg;
  reg sum_enable_reg;
  reg [QUAD_W-1:0] sum_turn_x_reg;
  reg [QUAD_W-1:0] sum_turn_y_reg;
  reg rotated_valid_reg;
  reg rotated_enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      partial_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
      rotated_valid_reg <= 1'b0;
    end else begin
      partial_valid_reg <= lookup_valid_reg;
      sum_valid_reg <= partial_valid_reg;
      rotated_valid_reg <= sum_valid_reg;
    end
    partial_enable_reg <= lookup_enable_reg;
    partial_turn_x_reg <= lookup_turn_x_reg;
    partial_turn_y_reg <= lookup_turn_y_reg;
    sum_enable_reg <= partial_enable_reg;
    sum_turn_x_reg <= partial_turn_x_reg;
    sum_turn_y_reg <= partial_turn_y_reg;
    rotated_enable_reg <= sum_enable_reg;
  end

  // ROTATION OF EACH SLOT
  wire [BEAT_W-1:0] rotated_data;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [2*ROT_W-1:0] fine = (slot % 2 == 0) ? lookup_x_reg : lookup_y_reg;
      wire [ROT_W-1:0] cosine = fine[ROT_W+:ROT_W];
      wire [ROT_W-1:0] sine = fine[0+:ROT_W];
      wire signed [HIGH_W:0] cosine_high = {1'b0, cosine[ROT_W-1:LOW_W]};
      wire signed [HIGH_W:0] sine_high = {1'b0, sine[ROT_W-1:LOW_W]};
      wire signed [LOW_W:0] cosine_low = {1'b0, cosine[LOW_W-1:0]};
      wire signed [LOW_W:0] sine_low = {1'b0, sine[LOW_W-1:0]};
      wire signed [NCO_W-1:0] symbol_x = lookup_data_reg[slot*NCO_SLOT_W+:NCO_W];
      wire signed [NCO_W-1:0] symbol_y = lookup_data_reg[slot*NCO_SLOT_W+NCO_W+:NCO_W];

      // Partial products by the high and low bits of the table entry
      reg signed [HIGH_PRODUCT_W-1:0] high_xc_reg;
      reg signed [HIGH_PRODUCT_W-1:0] high_ys_reg;
      reg signed [HIGH_PRODUCT_W-1:0] high_xs_reg;
      reg signed [HIGH_PRODUCT_W-1:0] high_yc_reg;
      reg signed [LOW_PRODUCT_W-1:0] low_xc_reg;
      reg signed [LOW_PRODUCT_W-1:0] low_ys_reg;
      reg signed [LOW_PRODUCT_W-1:0] low_xs_reg;
      reg signed [LOW_PRODUCT_W-1:0] low_yc_reg;

      always @(posedge clk) begin
        high_xc_reg <= symbol_x * cosine_high;
        high_ys_reg <= symbol_y * sine_high;
        high_xs_reg <= symbol_x * sine_high;
        high_yc_reg <= symbol_y * cosine_high;
        low_xc_reg  <= symbol_x * cosine_low;
        low_ys_reg  <= symbol_y * sine_low;
        low_xs_reg  <= symbol_x * sine_low;
        low_yc_reg  <= symbol_y * cosine_low;
      end

      // Sums and rounding
      // The low bits of the sums are dropped by the shift.
      wire signed [SUM_W-1:0] product_xc = whole_product(high_xc_reg, low_xc_reg);
      wire signed [SUM_W-1:0] product_ys = whole_product(high_ys_reg, low_ys_reg);
      wire signed [SUM_W-1:0] product_xs = whole_product(high_xs_reg, low_xs_reg);
      wire signed [SUM_W-1:0] product_yc = whole_product(high_yc_reg, low_yc_reg);
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] sum_i = product_xc - product_ys + $signed(ROUNDING);
      wire signed [SUM_W-1:0] sum_q = product_xs + product_yc + $signed(ROUNDING);
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [SCALED_W-1:0] scaled_i_reg;
      reg signed [SCALED_W-1:0] scaled_q_reg;

      always @(posedge clk) begin
        scaled_i_reg <= sum_i[SUM_W-1:FRACTION_W];
        scaled_q_reg <= sum_q[SUM_W-1:FRACTION_W];
      end

      // Saturation
      wire [SYM_W-1:0] fine_i = (scaled_i_reg > SCALED_MAX) ? SYM_MAX :
          (scaled_i_reg < SCALED_MIN) ? SYM_MIN : scaled_i_reg[SYM_W-1:0];
      wire [SYM_W-1:0] fine_q = (scaled_q_reg > SCALED_MAX) ? SYM_MAX :
          (scaled_q_reg < SCALED_MIN) ? SYM_MIN : scaled_q_reg[SYM_W-1:0];

      // Coarse quarter turns
      wire [QUAD_W-1:0] turn = (slot % 2 == 0) ? sum_turn_x_reg : sum_turn_y_reg;
      reg [SLOT_W-1:0] symbol_reg;

      always @(posedge clk) begin
        case (turn)
          2'd0: symbol_reg <= {fine_q, fine_i};
          2'd1: symbol_reg <= {fine_i, -fine_q};
          2'd2: symbol_reg <= {-fine_q, -fine_i};
          default: symbol_reg <= {-fine_i, fine_q};
        endcase
      end

      assign rotated_data[slot*SLOT_W+:SLOT_W] = symbol_reg;
    end
  endgenerate

  assign rot_data  = rotated_data;
  assign rot_valid = rotated_valid_reg;

  // LOOKAHEAD AND OUTPUT
  nyk_cpr_rotate_fix lookahead (
      .clk           (clk),
      .rst           (rst),
      .rot_data      (rotated_data),
      .rot_valid     (rotated_valid_reg),
      .rot_enable    (rotated_enable_reg),
      .decision_valid(decision_valid),
      .fix_x         (fix_x),
      .fix_y         (fix_y),
      .header_age    (header_age),
      .header_slot   (header_slot),
      .mark_header   (mark_header),
      .mark_slip_x   (mark_slip_x),
      .mark_slip_y   (mark_slip_y),
      .acquired_set  (acquired_set),
      .acquired_clear(acquired_clear),
      .m_sym_data    (m_sym_data),
      .m_sym_valid   (m_sym_valid),
      .m_sym_user    (m_sym_user)
  );

endmodule
