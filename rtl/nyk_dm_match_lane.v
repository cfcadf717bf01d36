// Matcher lane that steps INTERLEAVE blocks in turn, one step of one block a cycle.
`include "nyk_defs.vh"

module nyk_dm_match_lane #(
    parameter LIFT = `NYK_LIFT,
    parameter INTERLEAVE = 4
) (
    input wire clk,
    input wire rst,

    // START
    input  wire                        start_valid,
    input  wire [          LIFT/2-1:0] start_data,    // first input bit at LIFT/2-1
    input  wire [`NYK_DM_WEIGHT_W-1:0] start_weight,
    input  wire [ `NYK_DM_RATIO_W-1:0] start_ratio,
    output wire                        slot_open,

    // BLOCK OUT
    output reg              done_valid,
    output reg [LIFT/2-1:0] done_data    // zero while done_valid is low
);

  localparam N = LIFT / 2;
  localparam COUNT_W = `NYK_DM_COUNT_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam RANGE_W = `NYK_DM_RANGE_W;
  localparam RATIO_W = `NYK_DM_RATIO_W;
  localparam WORK_STAGES = 4;
  localparam SPLIT_W = RATIO_W / 2;
  localparam PART_W = RANGE_W + 1 + SPLIT_W;
  localparam DELAY_STAGES = INTERLEAVE - WORK_STAGES;
  localparam PRODUCT_W = RANGE_W + 1 + RATIO_W;
  localparam CANDIDATE_W = COUNT_W + RATIO_W;
  localparam [COUNT_W:0] BLOCK_N_WIDE = N;
  localparam [COUNT_W-1:0] BLOCK_N = BLOCK_N_WIDE[COUNT_W-1:0];

  generate
    if (INTERLEAVE < WORK_STAGES) begin : g_interleave_check
      nyk_dm_match_lane_interleave_below_4 u_interleave_check ();
    end
  endgenerate

  // STEP START
  reg                  a_valid_reg;
  reg  [  COUNT_W-1:0] a_count_reg;  // n
  reg  [ WEIGHT_W-1:0] a_weight_reg;  // w
  reg  [    RANGE_W:0] a_range_reg;  // R, 4096 before the first step
  reg  [  RANGE_W-1:0] a_window_reg;  // V
  reg  [   PART_W-1:0] a_high_reg;  // R times the ratio's top 7 bits
  reg  [   PART_W-1:0] a_low_reg;  // R times its bottom 7 bits
  reg                  a_zero_reg;  // w = 0
  reg                  a_full_reg;  // w = n
  reg  [        N-1:0] a_input_reg;  // unread input bits, next at N-1
  reg  [        N-2:0] a_output_reg;  // output bits so far, latest at N-2

  // SPLIT PRODUCT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product = {a_high_reg, {SPLIT_W{1'b0}}} + {{SPLIT_W{1'b0}}, a_low_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  RATIO_W-1:0] next_inverse;

  nyk_dm_inverse_table u_inverse (
      .count  (a_count_reg - 1'b1),
      .inverse(next_inverse)
  );

  reg                b_valid_reg;
  reg [ COUNT_W-1:0] b_count_reg;
  reg [WEIGHT_W-1:0] b_weight_reg;
  reg [   RANGE_W:0] b_range_reg;
  reg [ RANGE_W-1:0] b_window_reg;
  reg [   RANGE_W:0] b_product_reg;  // (R * ratio) >> 14
  reg [ RATIO_W-1:0] b_inverse_reg;  // inv(n - 1)
  reg [ COUNT_W-1:0] b_zero_gap_reg;  // n - 1 - w
  reg [ COUNT_W-1:0] b_one_gap_reg;  // n - w
  reg                b_zero_reg;
  reg                b_full_reg;
  reg [       N-1:0] b_input_reg;
  reg [       N-2:0] b_output_reg;

  always @(posedge clk) begin
    b_count_reg   <= a_count_reg;
    b_weight_reg  <= a_weight_reg;
    b_range_reg   <= a_range_reg;
    b_window_reg  <= a_window_reg;
    b_product_reg <= product[PRODUCT_W-1:RATIO_W];
    b_inverse_reg <= next_inverse;
    b_zero_gap_reg <= a_count_reg - 1'b1 - {1'b0, a_weight_reg};
    b_one_gap_reg <= a_count_reg - {1'b0, a_weight_reg};
    b_zero_reg    <= a_zero_reg;
    b_full_reg    <= a_full_reg;
    b_input_reg   <= a_input_reg;
    b_output_reg  <= a_output_reg;
  end

  // DECISION
  // Both ratios of the next step are formed here, beside the compare, and
  // the bit picks one in the next stage.
  wire [  RANGE_W:0] split = b_zero_reg ? b_range_reg : (b_full_reg ? {(RANGE_W + 1) {1'b0}} : b_product_reg);
  wire one = ({1'b0, b_window_reg} >= split);
  wire [RANGE_W-1:0] window_left = b_window_reg - split[RANGE_W-1:0];  // used only when V >= T0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CANDIDATE_W-1:0] zero_candidate = b_zero_gap_reg * b_inverse_reg;
  wire [CANDIDATE_W-1:0] one_candidate = b_one_gap_reg * b_inverse_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg c_valid_reg;
  reg [COUNT_W-1:0] c_count_reg;
  reg [WEIGHT_W-1:0] c_weight_reg;
  reg [RANGE_W:0] c_range_reg;  // 1..4096 before normalizing
  reg [RANGE_W-1:0] c_window_reg;
  reg [RATIO_W-1:0] c_zero_ratio_reg;
  reg [RATIO_W-1:0] c_one_ratio_reg;
  reg c_bit_reg;
  reg [N-1:0] c_input_reg;
  reg [N-2:0] c_output_reg;

  always @(posedge clk) begin
    c_count_reg      <= b_count_reg - 1'b1;
    c_weight_reg     <= b_weight_reg - {{(WEIGHT_W - 1) {1'b0}}, one};
    c_range_reg      <= one ? b_range_reg - split : split;
    c_window_reg     <= one ? window_left : b_window_reg;
    c_zero_ratio_reg <= zero_candidate[RATIO_W-1:0];
    c_one_ratio_reg  <= one_candidate[RATIO_W-1:0];
    c_bit_reg        <= one;
    c_input_reg      <= b_input_reg;
    c_output_reg     <= b_output_reg;
  end

  // NORMALIZATION
  wire [      3:0] shift;
  wire [RANGE_W:0] range_shifted;

  nyk_dm_normalize u_normalize (
      .range_value  (c_range_reg),
      .shift        (shift),
      .range_shifted(range_shifted)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*RANGE_W-1:0] window_shifted = {c_window_reg, c_input_reg[N-1-:RANGE_W]} << shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        N-2:0] output_next = {c_bit_reg, c_output_reg[N-2:1]};
  wire                 last_step = (c_count_reg == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      done_valid <= 1'b0;
      done_data  <= {N{1'b0}};
    end else begin
      done_valid <= c_valid_reg && last_step;
      done_data  <= (c_valid_reg && last_step) ? {c_bit_reg, c_output_reg} : {N{1'b0}};
    end
  end

  reg                d_valid_reg;
  reg [ COUNT_W-1:0] d_count_reg;
  reg [WEIGHT_W-1:0] d_weight_reg;
  reg [   RANGE_W:0] d_range_reg;
  reg [ RANGE_W-1:0] d_window_reg;
  reg [ RATIO_W-1:0] d_ratio_reg;
  reg                d_zero_reg;
  reg                d_full_reg;
  reg [       N-1:0] d_input_reg;
  reg [       N-2:0] d_output_reg;

  always @(posedge clk) begin
    d_count_reg  <= c_count_reg;
    d_weight_reg <= c_weight_reg;
    d_range_reg  <= range_shifted;
    d_window_reg <= window_shifted[2*RANGE_W-1:RANGE_W];
    d_ratio_reg  <= c_bit_reg ? c_one_ratio_reg : c_zero_ratio_reg;
    d_zero_reg   <= (c_weight_reg == {WEIGHT_W{1'b0}});
    d_full_reg   <= ({1'b0, c_weight_reg} == c_count_reg);
    d_input_reg  <= c_input_reg << shift;
    d_output_reg <= output_next;
  end

  // PARTIAL PRODUCTS
  // The next step's R times ratio is split in two halves here, so that
  // the first stage only adds them.
  wire [PART_W-1:0] high_part = d_range_reg * d_ratio_reg[RATIO_W-1:SPLIT_W];
  wire [PART_W-1:0] low_part = d_range_reg * d_ratio_reg[SPLIT_W-1:0];

  // Loop state after the step: valid, n, w, R, V, both partial products,
  // w = 0, w = n, input, output
  localparam STATE_W = 1 + COUNT_W + WEIGHT_W + RANGE_W + 1 + RANGE_W + 2 * PART_W + 2 + 2 * N - 1;

  wire [STATE_W-1:0] step_state = {
    d_valid_reg,
    d_count_reg,
    d_weight_reg,
    d_range_reg,
    d_window_reg,
    high_part,
    low_part,
    d_zero_reg,
    d_full_reg,
    d_input_reg,
    d_output_reg
  };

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
      a_count_reg  <= BLOCK_N;
      a_weight_reg <= start_weight;
      a_range_reg  <= {1'b1, {RANGE_W{1'b0}}};
      a_window_reg <= start_data[N-1-:RANGE_W];
      a_high_reg   <= {1'b0, start_ratio[RATIO_W-1:SPLIT_W], {RANGE_W{1'b0}}};
      a_low_reg    <= {1'b0, start_ratio[SPLIT_W-1:0], {RANGE_W{1'b0}}};
      a_zero_reg   <= (start_weight == {WEIGHT_W{1'b0}});
      a_full_reg   <= ({1'b0, start_weight} == BLOCK_N);
      a_input_reg  <= start_data << RANGE_W;
      a_output_reg <= {(N - 1) {1'b0}};
    end else begin
      {a_count_reg, a_weight_reg, a_range_reg, a_window_reg, a_high_reg, a_low_reg, a_zero_reg, a_full_reg,
       a_input_reg, a_output_reg} <= ring_state[STATE_W-2:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= start_valid || ring_state[STATE_W-1];
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg && !last_step;
    end
  end

endmodule
