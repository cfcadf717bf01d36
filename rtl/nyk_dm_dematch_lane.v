// Dematcher lane that steps INTERLEAVE received blocks in turn and keeps each index in carry-save form.
`include "nyk_defs.vh"

module nyk_dm_dematch_lane #(
    parameter LIFT = `NYK_LIFT,
    parameter INTERLEAVE = 3,
    parameter WAIT_W = 3
) (
    input wire clk,
    input wire rst,

    // START
    input  wire                        start_valid,
    input  wire [          LIFT/2-1:0] start_data,    // received bit i at bit i
    input  wire [`NYK_DM_WEIGHT_W-1:0] start_weight,
    input  wire [ `NYK_DM_RATIO_W-1:0] start_ratio,
    input  wire [  `NYK_DM_SIZE_W-1:0] start_size,
    input  wire [          WAIT_W-1:0] start_wait,
    output wire                        slot_open,

    // INDEX OUT (every field zero while done_valid is low)
    output wire                       done_valid,
    output wire [         LIFT/2-1:0] done_upper,   // index bits above the bottom 12
    output wire [         LIFT/2-1:0] done_carry,   // carries still to add to done_upper
    output wire [`NYK_DM_RANGE_W-1:0] done_bottom,
    output wire [`NYK_DM_COUNT_W-1:0] done_drop,    // m = 12 + s - k
    output wire [ `NYK_DM_SIZE_W-1:0] done_size,
    output wire                       done_error,
    output wire [         WAIT_W-1:0] done_wait
);

  localparam N = LIFT / 2;
  localparam COUNT_W = `NYK_DM_COUNT_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam RANGE_W = `NYK_DM_RANGE_W;
  localparam RATIO_W = `NYK_DM_RATIO_W;
  localparam SIZE_W = `NYK_DM_SIZE_W;
  localparam WORK_STAGES = 3;
  localparam LOW_W = 4;  // ratio bits of each partial product
  localparam MID_W = 5;
  localparam HIGH_W = RATIO_W - LOW_W - MID_W;
  localparam LOW_PART_W = RANGE_W + 1 + LOW_W;
  localparam MID_PART_W = RANGE_W + 1 + MID_W;
  localparam HIGH_PART_W = RANGE_W + 1 + HIGH_W;
  localparam DELAY_STAGES = INTERLEAVE - WORK_STAGES;
  localparam PRODUCT_W = RANGE_W + 1 + RATIO_W;
  localparam CANDIDATE_W = COUNT_W + RATIO_W;
  localparam [COUNT_W:0] BLOCK_N_WIDE = N;
  localparam [COUNT_W-1:0] BLOCK_N = BLOCK_N_WIDE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] RANGE_BITS = RANGE_W;

  generate
    if (INTERLEAVE < WORK_STAGES) begin : g_interleave_check
      nyk_dm_dematch_lane_interleave_below_3 u_interleave_check ();
    end
  endgenerate

  // STEP START
  reg a_valid_reg;
  reg [COUNT_W-1:0] a_count_reg;  // n
  reg [WEIGHT_W-1:0] a_weight_reg;  // w
  reg [RANGE_W:0] a_range_reg;  // R, 4096 before the first step
  reg [HIGH_PART_W-1:0] a_high_reg;  // R times the ratio's top 5 bits
  reg [MID_PART_W-1:0] a_mid_reg;  // R times its middle 5 bits
  reg [LOW_PART_W-1:0] a_low_reg;  // R times its bottom 4 bits
  reg a_zero_reg;  // w = 0
  reg a_full_reg;  // w = n
  reg [N-1:0] a_received_reg;  // bits still to step, next at bit 0
  reg [RANGE_W-1:0] a_bottom_reg;
  reg [N-1:0] a_upper_reg;
  reg [N-1:0] a_carry_reg;
  reg [COUNT_W-1:0] a_drop_reg;  // shifts so far plus 12 - k, so m after the last step
  reg [SIZE_W-1:0] a_size_reg;
  reg a_error_reg;
  reg [WAIT_W-1:0] a_wait_reg;

  // SPLIT PRODUCT AND FORCED BITS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product = {a_high_reg, {(LOW_W + MID_W) {1'b0}}} + {{HIGH_W{1'b0}}, a_mid_reg, {LOW_W{1'b0}}}
      + {{(HIGH_W + MID_W) {1'b0}}, a_low_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RATIO_W-1:0] next_inverse;
  wire forced = a_zero_reg || a_full_reg;
  wire bit_value = a_zero_reg ? 1'b0 : (a_full_reg ? 1'b1 : a_received_reg[0]);

  nyk_dm_inverse_table u_inverse (
      .count  (a_count_reg - 1'b1),
      .inverse(next_inverse)
  );

  reg                b_valid_reg;
  reg [ COUNT_W-1:0] b_count_reg;  // n - 1
  reg [WEIGHT_W-1:0] b_weight_reg;  // w after the bit
  reg [   RANGE_W:0] b_range_reg;
  reg [   RANGE_W:0] b_split_reg;  // T0
  reg [ RATIO_W-1:0] b_inverse_reg;  // inv(n - 1)
  reg [ COUNT_W-1:0] b_gap_reg;  // n - 1 - w after the bit
  reg                b_bit_reg;
  reg [       N-1:0] b_received_reg;
  reg [ RANGE_W-1:0] b_bottom_reg;
  reg [       N-1:0] b_upper_reg;
  reg [       N-1:0] b_carry_reg;
  reg [ COUNT_W-1:0] b_drop_reg;
  reg [  SIZE_W-1:0] b_size_reg;
  reg                b_error_reg;
  reg [  WAIT_W-1:0] b_wait_reg;

  always @(posedge clk) begin
    b_count_reg <= a_count_reg - 1'b1;
    b_weight_reg <= a_weight_reg - {{(WEIGHT_W - 1) {1'b0}}, bit_value};
    b_range_reg <= a_range_reg;
    b_split_reg    <= a_zero_reg ? a_range_reg : (a_full_reg ? {(RANGE_W + 1) {1'b0}} : product[PRODUCT_W-1:RATIO_W]);
    b_inverse_reg <= next_inverse;
    b_gap_reg <= a_count_reg - {1'b0, a_weight_reg} - {{(COUNT_W - 1) {1'b0}}, !bit_value};
    b_bit_reg <= bit_value;
    b_received_reg <= a_received_reg >> 1;
    b_bottom_reg <= a_bottom_reg;
    b_upper_reg <= a_upper_reg;
    b_carry_reg <= a_carry_reg;
    b_drop_reg <= a_drop_reg;
    b_size_reg <= a_size_reg;
    b_error_reg <= a_error_reg || (forced && bit_value != a_received_reg[0]);
    b_wait_reg <= a_wait_reg;
  end

  // RANGE UPDATE AND NEXT RATIO
  wire [RANGE_W:0] range_left = b_bit_reg ? b_range_reg - b_split_reg : b_split_reg;
  wire [3:0] shift;
  wire [RANGE_W:0] range_shifted;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CANDIDATE_W-1:0] next_ratio = b_gap_reg * b_inverse_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  nyk_dm_normalize u_normalize (
      .range_value  (range_left),
      .shift        (shift),
      .range_shifted(range_shifted)
  );

  reg                c_valid_reg;
  reg [ COUNT_W-1:0] c_count_reg;
  reg [WEIGHT_W-1:0] c_weight_reg;
  reg [   RANGE_W:0] c_range_reg;
  reg [ RATIO_W-1:0] c_ratio_reg;
  reg [ RANGE_W-1:0] c_added_reg;  // T0 when the bit is 1, else 0
  reg [         3:0] c_shift_reg;
  reg [       N-1:0] c_received_reg;
  reg [ RANGE_W-1:0] c_bottom_reg;
  reg [       N-1:0] c_upper_reg;
  reg [       N-1:0] c_carry_reg;
  reg [ COUNT_W-1:0] c_drop_reg;
  reg [  SIZE_W-1:0] c_size_reg;
  reg                c_error_reg;
  reg [  WAIT_W-1:0] c_wait_reg;

  // T0 is below 4096 whenever the bit is 1: a forced 1 adds 0, and
  // otherwise T0 <= R - 1.
  always @(posedge clk) begin
    c_count_reg    <= b_count_reg;
    c_weight_reg   <= b_weight_reg;
    c_range_reg    <= range_shifted;
    c_ratio_reg    <= next_ratio[RATIO_W-1:0];
    c_added_reg    <= b_bit_reg ? b_split_reg[RANGE_W-1:0] : {RANGE_W{1'b0}};
    c_shift_reg    <= shift;
    c_received_reg <= b_received_reg;
    c_bottom_reg   <= b_bottom_reg;
    c_upper_reg    <= b_upper_reg;
    c_carry_reg    <= b_carry_reg;
    c_drop_reg     <= b_drop_reg;
    c_size_reg     <= b_size_reg;
    c_error_reg    <= b_error_reg;
    c_wait_reg     <= b_wait_reg;
  end

  // INDEX UPDATE
  // The carry out of the bottom goes into the carry vector at its lowest
  // bit, which is always clear there: after a carry the interval ends
  // below the next multiple of 4096 until the next doubling.
  wire [RANGE_W:0] bottom_sum = {1'b0, c_bottom_reg} + {1'b0, c_added_reg};
  wire [N+RANGE_W-1:0] index_shifted = {c_upper_reg, bottom_sum[RANGE_W-1:0]} << c_shift_reg;
  wire [      N-1:0] carry_shifted = (c_carry_reg | {{(N - 1) {1'b0}}, bottom_sum[RANGE_W]}) << c_shift_reg;
  wire [COUNT_W-1:0] drop_next = c_drop_reg + {{(COUNT_W - 4) {1'b0}}, c_shift_reg};
  wire last_step = (c_count_reg == {COUNT_W{1'b0}});

  // PARTIAL PRODUCTS
  // The next step's R times ratio is split in three parts beside the index
  // update, so that the first stage only adds them.
  wire [HIGH_PART_W-1:0] high_part = c_range_reg * c_ratio_reg[RATIO_W-1:LOW_W+MID_W];
  wire [MID_PART_W-1:0] mid_part = c_range_reg * c_ratio_reg[LOW_W+MID_W-1:LOW_W];
  wire [LOW_PART_W-1:0] low_part = c_range_reg * c_ratio_reg[LOW_W-1:0];

  // Loop state after the step: valid, n, w, R, the partial products, w = 0, w = n,
  // received bits, bottom, upper, carry, m so far, k, weight error, wait
  localparam STATE_W = 1 + COUNT_W + WEIGHT_W + RANGE_W + 1 + HIGH_PART_W + MID_PART_W + LOW_PART_W + 2 + N + RANGE_W + 2 * N + COUNT_W +
      SIZE_W + 1 + WAIT_W;

  wire [STATE_W-1:0] step_state = {
    c_valid_reg && !last_step,
    c_count_reg,
    c_weight_reg,
    c_range_reg,
    high_part,
    mid_part,
    low_part,
    c_weight_reg == {WEIGHT_W{1'b0}},
    {1'b0, c_weight_reg} == c_count_reg,
    c_received_reg,
    index_shifted[RANGE_W-1:0],
    index_shifted[N+RANGE_W-1:RANGE_W],
    carry_shifted,
    drop_next,
    c_size_reg,
    c_error_reg,
    c_wait_reg
  };

  // The last step goes straight to the index unit, whose input register
  // takes the lanes merged by OR.
  assign done_valid  = c_valid_reg && last_step;
  assign done_upper  = done_valid ? index_shifted[N+RANGE_W-1:RANGE_W] : {N{1'b0}};
  assign done_carry  = done_valid ? carry_shifted : {N{1'b0}};
  assign done_bottom = done_valid ? index_shifted[RANGE_W-1:0] : {RANGE_W{1'b0}};
  assign done_drop   = done_valid ? drop_next : {COUNT_W{1'b0}};
  assign done_size   = done_valid ? c_size_reg : {SIZE_W{1'b0}};
  assign done_error  = done_valid && c_error_reg;
  assign done_wait   = done_valid ? c_wait_reg : {WAIT_W{1'b0}};

  // SPARE STAGES
  wire [STATE_W-1:0] ring_state;

  generate
    if (DELAY_STAGES > 0) begin : g_delay
      reg [STATE_W-1:0] delay_reg[0:DELAY_STAGES-1];
      integer stage;

      always @(posedge clk) begin
        if (rst) begin
          for (stage = 0; stage < DELAY_STAGES; stage = stage + 1)
          delay_reg[stage] <= {STATE_W{1'b0}};
        end else begin
          delay_reg[0] <= step_state;
          for (stage = 1; stage < DELAY_STAGES; stage = stage + 1)
          delay_reg[stage] <= delay_reg[stage-1];
        end
      end

      assign ring_state = delay_reg[DELAY_STAGES-1];
    end else begin : g_direct
      assign ring_state = step_state;
    end
  endgenerate

  assign slot_open = !ring_state[STATE_W-1];

  // LOOP ENTRY
  always @(posedge clk) begin
    if (start_valid) begin
      a_count_reg    <= BLOCK_N;
      a_weight_reg   <= start_weight;
      a_range_reg    <= {1'b1, {RANGE_W{1'b0}}};
      a_high_reg     <= {1'b0, start_ratio[RATIO_W-1:LOW_W+MID_W], {RANGE_W{1'b0}}};
      a_mid_reg      <= {1'b0, start_ratio[LOW_W+MID_W-1:LOW_W], {RANGE_W{1'b0}}};
      a_low_reg      <= {1'b0, start_ratio[LOW_W-1:0], {RANGE_W{1'b0}}};
      a_zero_reg     <= (start_weight == {WEIGHT_W{1'b0}});
      a_full_reg     <= ({1'b0, start_weight} == BLOCK_N);
      a_received_reg <= start_data;
      a_bottom_reg   <= {RANGE_W{1'b0}};
      a_upper_reg    <= {N{1'b0}};
      a_carry_reg    <= {N{1'b0}};
      a_drop_reg     <= RANGE_BITS - {1'b0, start_size};
      a_size_reg     <= start_size;
      a_error_reg    <= 1'b0;
      a_wait_reg     <= start_wait;
    end else begin
      {a_count_reg, a_weight_reg, a_range_reg, a_high_reg, a_mid_reg, a_low_reg, a_zero_reg, a_full_reg, a_received_reg,
       a_bottom_reg, a_upper_reg, a_carry_reg, a_drop_reg, a_size_reg, a_error_reg,
       a_wait_reg} <= ring_state[STATE_W-2:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= start_valid || ring_state[STATE_W-1];
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
    end
  end

endmodule
