// Final check: syndrome and corrected-bit count of a buffer in CHECK.
`include "nyk_defs.vh"

module nyk_dec_check #(
    parameter LIFT   = `NYK_LIFT,
    parameter LIFT_W = 8
) (
    input wire clk,
    input wire rst,

    // START
    input wire                     check_start,
    input wire [`NYK_BUF_ID_W-1:0] check_buffer,
    input wire [  `NYK_RATE_W-1:0] check_rate,

    // READ PORT
    output reg                         chk_rd_valid,
    output reg  [     `NYK_WORD_W-1:0] chk_rd_word_a,
    output reg  [     `NYK_WORD_W-1:0] chk_rd_word_b,
    input  wire [`NYK_POST_W*LIFT-1:0] chk_rd_post_a,
    input  wire [`NYK_POST_W*LIFT-1:0] chk_rd_post_b,
    input  wire [            LIFT-1:0] chk_rd_hard_a,
    input  wire [            LIFT-1:0] chk_rd_hard_b,

    // ROTATION AND ITERATION LOOKUP
    output wire [           `NYK_BUF_ID_W-1:0] lookup_buffer,
    output wire [              `NYK_COL_W-1:0] lookup_column_a,
    output wire [              `NYK_COL_W-1:0] lookup_column_b,
    input  wire [            `NYK_SHIFT_W-1:0] rotation_a,
    input  wire [            `NYK_SHIFT_W-1:0] rotation_b,
    input  wire [`NYK_BUFFERS*`NYK_ITER_W-1:0] iterations,

    // RESULT
    output reg                          check_done,
    output reg [     `NYK_BUF_ID_W-1:0] check_done_buffer,
    output reg                          check_uncorrectable,
    output reg [       `NYK_ITER_W-1:0] check_iterations,
    output reg [`NYK_CHECK_COUNT_W-1:0] check_corrected,
    output reg [`NYK_CHECK_COUNT_W-1:0] check_bits
);

  localparam ID_W = `NYK_BUF_ID_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam ROW_W = `NYK_ROW_W;
  localparam PAIR_W = `NYK_PAIR_W;
  localparam COL_W = `NYK_COL_W;
  localparam COLS = `NYK_BASE_COLS;
  localparam WORD_W = `NYK_WORD_W;
  localparam SHIFT_W = `NYK_SHIFT_W;
  localparam EDGE_W = `NYK_EDGE_W;
  localparam ITER_W = `NYK_ITER_W;
  localparam POST_W = `NYK_POST_W;
  localparam COUNT_W = `NYK_CHECK_COUNT_W;
  localparam GROUP_W = 64;
  localparam GROUPS = 2 * LIFT / GROUP_W;
  localparam GROUP_COUNT_W = 7;
  localparam [ROW_W-1:0] CORE_ROWS = `NYK_CORE_ROWS;
  localparam [COUNT_W-1:0] CORE_COLS = `NYK_CORE_COLS;

  integer k;

  function [GROUP_COUNT_W-1:0] popcount64;
    input [GROUP_W-1:0] bits;
    reg [1:0] low_pair;
    reg [1:0] high_pair;
    reg [2:0] nibble[0:15];
    reg [3:0] low_half;
    reg [3:0] high_half;
    reg [4:0] quarter[0:3];
    integer j;
    begin
      for (j = 0; j < 16; j = j + 1) begin
        low_pair  = {1'b0, bits[4*j]} + {1'b0, bits[4*j+1]};
        high_pair = {1'b0, bits[4*j+2]} + {1'b0, bits[4*j+3]};
        nibble[j] = {1'b0, low_pair} + {1'b0, high_pair};
      end
      for (j = 0; j < 4; j = j + 1) begin
        low_half   = {1'b0, nibble[4*j]} + {1'b0, nibble[4*j+1]};
        high_half  = {1'b0, nibble[4*j+2]} + {1'b0, nibble[4*j+3]};
        quarter[j] = {1'b0, low_half} + {1'b0, high_half};
      end
      popcount64 = {2'b00, quarter[0]} + {2'b00, quarter[1]} + {2'b00, quarter[2]} +
          {2'b00, quarter[3]};
    end
  endfunction

  // SEQUENCER
  // The read of row 0, pair 0 is prepared in the cycle of check_start.
  reg                busy_reg;
  reg  [   ID_W-1:0] buffer_reg;
  reg  [ RATE_W-1:0] rate_reg;
  reg  [  ROW_W-1:0] row_reg;
  reg  [ PAIR_W-1:0] pair_reg;
  reg  [   COLS-1:0] counted_reg;

  wire [  ROW_W-1:0] lookup_row = check_start ? {ROW_W{1'b0}} : row_reg;
  wire [ PAIR_W-1:0] lookup_pair = check_start ? {PAIR_W{1'b0}} : pair_reg;
  wire [  ROW_W-1:0] last_row = CORE_ROWS - 1'b1 + rate_reg;
  wire               request = check_start | busy_reg;
  wire [   COLS-1:0] counted = check_start ? {COLS{1'b0}} : counted_reg;

  wire [ PAIR_W-1:0] row_pairs;
  wire               used_a;
  wire               used_b;
  wire [  COL_W-1:0] column_a;
  wire [  COL_W-1:0] column_b;
  wire [ WORD_W-1:0] word_a;
  wire [ WORD_W-1:0] word_b;
  wire [SHIFT_W-1:0] shift_a;
  wire [SHIFT_W-1:0] shift_b;
  (* unused *)wire [ EDGE_W-1:0] unused_degree;
  (* unused *)wire [ PAIR_W-1:0] unused_write_pair;
  (* unused *)wire               unused_bank;
  (* unused *)wire [ WORD_W-1:0] unused_word;

  nyk_code_table #(
      .LIFT(LIFT)
  ) u_table (
      .row           (lookup_row),
      .pair          (lookup_pair),
      .write_position({PAIR_W{1'b0}}),
      .column        ({COL_W{1'b0}}),
      .row_pairs     (row_pairs),
      .row_degree    (unused_degree),
      .pair_used_a   (used_a),
      .pair_used_b   (used_b),
      .pair_column_a (column_a),
      .pair_column_b (column_b),
      .pair_word_a   (word_a),
      .pair_word_b   (word_b),
      .pair_shift_a  (shift_a),
      .pair_shift_b  (shift_b),
      .write_pair    (unused_write_pair),
      .column_bank   (unused_bank),
      .column_word   (unused_word)
  );

  wire row_ends = lookup_pair + 1'b1 == row_pairs;
  // Row 0 is never the last row, so the start cycle needs no rate and the
  // rate port only loads rate_reg.
  wire check_ends = row_ends && !check_start && row_reg == last_row;
  function column_bit;
    input [COLS-1:0] vector;
    input [COL_W-1:0] column;
    integer i;
    begin
      column_bit = 1'b0;
      for (i = 0; i < COLS; i = i + 1) begin
        if (column == i[COL_W-1:0]) column_bit = vector[i];
      end
    end
  endfunction

  wire count_a = used_a && !column_bit(counted, column_a);
  wire count_b = used_b && !column_bit(counted, column_b);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
    end else if (request) begin
      busy_reg <= !check_ends;
    end
    if (check_start) begin
      buffer_reg <= check_buffer;
      rate_reg   <= check_rate;
    end
    if (request) begin
      row_reg <= row_ends ? lookup_row + 1'b1 : lookup_row;
      pair_reg <= row_ends ? {PAIR_W{1'b0}} : lookup_pair + 1'b1;
      counted_reg <= counted | ({{(COLS - 1) {1'b0}}, count_a} << column_a) |
          ({{(COLS - 1) {1'b0}}, count_b} << column_b);
    end
  end

  // STAGE 1: READ REQUEST AND ROTATION LOOKUP
  reg               s1_first_reg;
  reg               s1_row_end_reg;
  reg               s1_last_reg;
  reg               s1_used_a_reg;
  reg               s1_used_b_reg;
  reg               s1_count_a_reg;
  reg               s1_count_b_reg;
  reg [  COL_W-1:0] s1_column_a_reg;
  reg [  COL_W-1:0] s1_column_b_reg;
  reg [SHIFT_W-1:0] s1_shift_a_reg;
  reg [SHIFT_W-1:0] s1_shift_b_reg;

  always @(posedge clk) begin
    if (rst) chk_rd_valid <= 1'b0;
    else chk_rd_valid <= request;
    chk_rd_word_a   <= word_a;
    chk_rd_word_b   <= word_b;
    s1_first_reg    <= lookup_pair == {PAIR_W{1'b0}};
    s1_row_end_reg  <= row_ends;
    s1_last_reg     <= check_ends;
    s1_used_a_reg   <= used_a;
    s1_used_b_reg   <= used_b;
    s1_count_a_reg  <= count_a;
    s1_count_b_reg  <= count_b;
    s1_column_a_reg <= column_a;
    s1_column_b_reg <= column_b;
    s1_shift_a_reg  <= shift_a;
    s1_shift_b_reg  <= shift_b;
  end

  assign lookup_buffer   = buffer_reg;
  assign lookup_column_a = s1_column_a_reg;
  assign lookup_column_b = s1_column_b_reg;

  // Only the low LIFT_W bits of the difference are a rotation amount.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] align_a = s1_shift_a_reg - rotation_a;
  wire [SHIFT_W-1:0] align_b = s1_shift_b_reg - rotation_b;
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGES 2 TO 4: DATA, HARD DECISIONS, THEN THE 1-BIT SHIFTERS
  // Posterior hard decisions are aligned to the row's check lanes for the
  // syndrome. The channel hard decisions are brought into the stored rotation
  // of the column for the corrected-bit count.
  reg                valid_reg                             [2:6];
  reg                first_reg                             [2:5];
  reg                row_end_reg                           [2:5];
  reg                last_reg                              [2:6];
  reg                used_a_reg                            [2:5];
  reg                used_b_reg                            [2:5];
  reg                count_a_reg                           [2:5];
  reg                count_b_reg                           [2:5];
  reg  [ LIFT_W-1:0] align_a_reg                           [2:4];
  reg  [ LIFT_W-1:0] align_b_reg                           [2:4];
  reg  [ LIFT_W-1:0] stored_a_reg                          [2:4];
  reg  [ LIFT_W-1:0] stored_b_reg                          [2:4];
  reg  [   LIFT-1:0] hard_post_a_reg;
  reg  [   LIFT-1:0] hard_post_b_reg;
  reg  [   LIFT-1:0] channel_hard_a_reg;
  reg  [   LIFT-1:0] channel_hard_b_reg;
  reg  [   LIFT-1:0] hard_post_late_a_reg;
  reg  [   LIFT-1:0] hard_post_late_b_reg;

  always @(posedge clk) begin
    if (rst) begin
      for (k = 2; k <= 6; k = k + 1) valid_reg[k] <= 1'b0;
    end else begin
      valid_reg[2] <= chk_rd_valid;
      for (k = 3; k <= 6; k = k + 1) valid_reg[k] <= valid_reg[k-1];
    end
  end

  always @(posedge clk) begin
    first_reg[2]   <= s1_first_reg;
    row_end_reg[2] <= s1_row_end_reg;
    last_reg[2]    <= s1_last_reg;
    used_a_reg[2]  <= s1_used_a_reg;
    used_b_reg[2]  <= s1_used_b_reg;
    count_a_reg[2] <= s1_count_a_reg;
    count_b_reg[2] <= s1_count_b_reg;
    align_a_reg[2]  <= align_a[LIFT_W-1:0];
    align_b_reg[2]  <= align_b[LIFT_W-1:0];
    stored_a_reg[2] <= rotation_a[LIFT_W-1:0];
    stored_b_reg[2] <= rotation_b[LIFT_W-1:0];
    for (k = 3; k <= 4; k = k + 1) begin
      align_a_reg[k]  <= align_a_reg[k-1];
      align_b_reg[k]  <= align_b_reg[k-1];
      stored_a_reg[k] <= stored_a_reg[k-1];
      stored_b_reg[k] <= stored_b_reg[k-1];
    end
    for (k = 3; k <= 5; k = k + 1) begin
      first_reg[k]   <= first_reg[k-1];
      row_end_reg[k] <= row_end_reg[k-1];
      used_a_reg[k]  <= used_a_reg[k-1];
      used_b_reg[k]  <= used_b_reg[k-1];
      count_a_reg[k] <= count_a_reg[k-1];
      count_b_reg[k] <= count_b_reg[k-1];
    end
    for (k = 3; k <= 6; k = k + 1) last_reg[k] <= last_reg[k-1];
  end

  reg [LIFT-1:0] hard_post_a;
  reg [LIFT-1:0] hard_post_b;

  always @(*) begin
    for (k = 0; k < LIFT; k = k + 1) begin
      hard_post_a[k] = chk_rd_post_a[k*POST_W+POST_W-1] |
          (chk_rd_post_a[k*POST_W+:POST_W] == {POST_W{1'b0}});
      hard_post_b[k] = chk_rd_post_b[k*POST_W+POST_W-1] |
          (chk_rd_post_b[k*POST_W+:POST_W] == {POST_W{1'b0}});
    end
  end

  // The read data are registered as hard decisions ahead of the shifters,
  // because the buffer drives them from across the unit border.
  always @(posedge clk) begin
    hard_post_a_reg      <= hard_post_a;
    hard_post_b_reg      <= hard_post_b;
    channel_hard_a_reg   <= chk_rd_hard_a;
    channel_hard_b_reg   <= chk_rd_hard_b;
    hard_post_late_a_reg <= hard_post_a_reg;
    hard_post_late_b_reg <= hard_post_b_reg;
  end

  wire [LIFT-1:0] aligned_a;
  wire [LIFT-1:0] aligned_b;
  wire [LIFT-1:0] channel_a;
  wire [LIFT-1:0] channel_b;

  nyk_dec_shifter #(
      .LIFT    (LIFT),
      .LANE_W  (1),
      .AMOUNT_W(LIFT_W),
      .SPLIT   (LIFT_W)
  ) u_align_a (
      .clk     (clk),
      .amount  (align_a_reg[4]),
      .data_in (hard_post_a_reg),
      .data_out(aligned_a)
  );

  nyk_dec_shifter #(
      .LIFT    (LIFT),
      .LANE_W  (1),
      .AMOUNT_W(LIFT_W),
      .SPLIT   (LIFT_W)
  ) u_align_b (
      .clk     (clk),
      .amount  (align_b_reg[4]),
      .data_in (hard_post_b_reg),
      .data_out(aligned_b)
  );

  nyk_dec_shifter #(
      .LIFT    (LIFT),
      .LANE_W  (1),
      .AMOUNT_W(LIFT_W),
      .SPLIT   (LIFT_W)
  ) u_channel_a (
      .clk     (clk),
      .amount  (stored_a_reg[4]),
      .data_in (channel_hard_a_reg),
      .data_out(channel_a)
  );

  nyk_dec_shifter #(
      .LIFT    (LIFT),
      .LANE_W  (1),
      .AMOUNT_W(LIFT_W),
      .SPLIT   (LIFT_W)
  ) u_channel_b (
      .clk     (clk),
      .amount  (stored_b_reg[4]),
      .data_in (channel_hard_b_reg),
      .data_out(channel_b)
  );

  // STAGE 5: SYNDROME AND GROUP COUNTS
  reg [LIFT-1:0] syndrome_reg;
  reg uncorrectable_reg;
  wire [LIFT-1:0] syndrome_next = (first_reg[5] ? {LIFT{1'b0}} : syndrome_reg) ^
      (aligned_a & {LIFT{used_a_reg[5]}}) ^ (aligned_b & {LIFT{used_b_reg[5]}});
  wire [2*LIFT-1:0] flipped = {
    (hard_post_late_b_reg ^ channel_b) & {LIFT{count_b_reg[5]}},
    (hard_post_late_a_reg ^ channel_a) & {LIFT{count_a_reg[5]}}
  };

  reg [GROUPS*GROUP_COUNT_W-1:0] group_count_reg;

  always @(posedge clk) begin
    if (valid_reg[5]) syndrome_reg <= syndrome_next;
    for (k = 0; k < GROUPS; k = k + 1)
    group_count_reg[k*GROUP_COUNT_W+:GROUP_COUNT_W] <= popcount64(flipped[k*GROUP_W+:GROUP_W]);
  end

  always @(posedge clk) begin
    if (rst || check_start) uncorrectable_reg <= 1'b0;
    else if (valid_reg[5] && row_end_reg[5] && (|syndrome_next)) uncorrectable_reg <= 1'b1;
  end

  // STAGE 6: TOTAL
  reg [COUNT_W-1:0] corrected_reg;
  reg [COUNT_W-1:0] corrected_next;

  always @(*) begin
    corrected_next = corrected_reg;
    for (k = 0; k < GROUPS; k = k + 1)
    corrected_next = corrected_next +
          {{(COUNT_W - GROUP_COUNT_W) {1'b0}}, group_count_reg[k*GROUP_COUNT_W+:GROUP_COUNT_W]};
  end

  always @(posedge clk) begin
    if (rst || check_start) corrected_reg <= {COUNT_W{1'b0}};
    else if (valid_reg[6]) corrected_reg <= corrected_next;
  end

  // RESULT
  reg [ITER_W-1:0] iterations_of_buffer;

  always @(*) begin
    iterations_of_buffer = {ITER_W{1'b0}};
    for (k = 0; k < `NYK_BUFFERS; k = k + 1) begin
      if (buffer_reg == k[ID_W-1:0]) iterations_of_buffer = iterations[k*ITER_W+:ITER_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      check_done <= 1'b0;
    end else begin
      check_done <= valid_reg[6] & last_reg[6];
    end
    check_done_buffer   <= buffer_reg;
    check_uncorrectable <= uncorrectable_reg;
    check_iterations    <= iterations_of_buffer;
    check_corrected     <= corrected_next;
    check_bits          <= (CORE_COLS + {{(COUNT_W - RATE_W) {1'b0}}, rate_reg}) << LIFT_W;
  end

endmodule
