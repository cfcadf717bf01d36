// Uncorrectable flag of the check engine against a syndrome from the code table.
`include "nyk_defs.vh"

module nyk_check_formal #(
    parameter LIFT = 32,
    parameter LIFT_W = 5
) (
    input wire                                clk,
    input wire                                rst,
    input wire [`NYK_BANK_WORDS*LIFT-1:0]     stored_a,
    input wire [`NYK_BANK_WORDS*LIFT-1:0]     stored_b,
    input wire [`NYK_BASE_COLS*LIFT_W-1:0]    rotation_of,
    input wire [`NYK_RATE_W-1:0]              rate
);

  localparam COLS = `NYK_BASE_COLS;
  localparam WORDS = `NYK_BANK_WORDS;
  localparam ROWS = `NYK_BASE_ROWS;
  localparam PAIRS = `NYK_MAX_PAIRS;
  localparam POST_W = `NYK_POST_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam COL_W = `NYK_COL_W;
  localparam WORD_W = `NYK_WORD_W;
  localparam PAIR_W = `NYK_PAIR_W;

  reg [1:0] phase = 2'd0;
  always @(posedge clk) if (phase != 2'd2) phase <= phase + 2'd1;

  // SYMBOLIC FRAME
  // Stored hard decisions of every bank word, the stored rotation of every
  // column and the rate are free but held for the whole run.
  reg [WORDS*LIFT-1:0] stored_a_last;
  reg [WORDS*LIFT-1:0] stored_b_last;
  reg [COLS*LIFT_W-1:0] rotation_last;
  reg [RATE_W-1:0] rate_last;

  always @(posedge clk) begin
    stored_a_last <= stored_a;
    stored_b_last <= stored_b;
    rotation_last <= rotation_of;
    rate_last     <= rate;
  end

  always @(*) begin
    assume (rate <= `NYK_RATE_MAX);
    if (phase != 2'd0) begin
      assume (stored_a == stored_a_last && stored_b == stored_b_last);
      assume (rotation_of == rotation_last && rate == rate_last);
    end
  end

  // ENGINE
  reg                    check_start;
  wire                   chk_rd_valid;
  wire [     WORD_W-1:0] chk_rd_word_a;
  wire [     WORD_W-1:0] chk_rd_word_b;
  reg  [POST_W*LIFT-1:0] chk_rd_post_a;
  reg  [POST_W*LIFT-1:0] chk_rd_post_b;
  wire [      COL_W-1:0] lookup_column_a;
  wire [      COL_W-1:0] lookup_column_b;
  reg  [`NYK_SHIFT_W-1:0] rotation_a;
  reg  [`NYK_SHIFT_W-1:0] rotation_b;
  wire                   check_done;
  wire                   check_uncorrectable;

  nyk_dec_check #(
      .LIFT  (LIFT),
      .LIFT_W(LIFT_W)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .check_start        (check_start),
      .check_buffer       (2'd0),
      .check_rate         (rate),
      .chk_rd_valid       (chk_rd_valid),
      .chk_rd_word_a      (chk_rd_word_a),
      .chk_rd_word_b      (chk_rd_word_b),
      .chk_rd_post_a      (chk_rd_post_a),
      .chk_rd_post_b      (chk_rd_post_b),
      .chk_rd_hard_a      ({LIFT{1'b0}}),
      .chk_rd_hard_b      ({LIFT{1'b0}}),
      .lookup_buffer      (),
      .lookup_column_a    (lookup_column_a),
      .lookup_column_b    (lookup_column_b),
      .rotation_a         (rotation_a),
      .rotation_b         (rotation_b),
      .iterations         ({(`NYK_BUFFERS * `NYK_ITER_W) {1'b0}}),
      .check_done         (check_done),
      .check_done_buffer  (),
      .check_uncorrectable(check_uncorrectable),
      .check_iterations   (),
      .check_corrected    (),
      .check_bits         ()
  );

  // ONE CHECK AFTER RESET
  always @(*) begin
    assume (rst == (phase == 2'd0));
    check_start = phase == 2'd1;
  end

  // BUFFER AND ROTATION TABLE
  // A hard decision of 1 is stored as -1 and a 0 as +1. Read data arrive two
  // cycles after the request.
  integer j;
  integer k;
  reg [WORD_W-1:0] word_a_reg[0:1];
  reg [WORD_W-1:0] word_b_reg[0:1];

  always @(posedge clk) begin
    word_a_reg[0] <= chk_rd_word_a;
    word_b_reg[0] <= chk_rd_word_b;
    word_a_reg[1] <= word_a_reg[0];
    word_b_reg[1] <= word_b_reg[0];
  end

  always @(*) begin
    chk_rd_post_a = {(POST_W * LIFT) {1'b0}};
    chk_rd_post_b = {(POST_W * LIFT) {1'b0}};
    for (k = 0; k < WORDS; k = k + 1) begin
      if (word_a_reg[1] == k[WORD_W-1:0]) begin
        for (j = 0; j < LIFT; j = j + 1)
          chk_rd_post_a[j*POST_W+:POST_W] = stored_a[k*LIFT+j] ? 8'hFF : 8'h01;
      end
      if (word_b_reg[1] == k[WORD_W-1:0]) begin
        for (j = 0; j < LIFT; j = j + 1)
          chk_rd_post_b[j*POST_W+:POST_W] = stored_b[k*LIFT+j] ? 8'hFF : 8'h01;
      end
    end
    rotation_a = {`NYK_SHIFT_W{1'b0}};
    rotation_b = {`NYK_SHIFT_W{1'b0}};
    for (k = 0; k < COLS; k = k + 1) begin
      if (lookup_column_a == k[COL_W-1:0]) rotation_a = {3'b000, rotation_of[k*LIFT_W+:LIFT_W]};
      if (lookup_column_b == k[COL_W-1:0]) rotation_b = {3'b000, rotation_of[k*LIFT_W+:LIFT_W]};
    end
  end

  // REFERENCE SYNDROME
  // Lane j of a column stored with rotation r holds bit (j + r) mod Z, and
  // check lane i of an edge with shift s sees bit (i + s) mod Z, which is lane
  // (i + s - r) mod Z of the stored word. The partial syndrome of a row after
  // pair p is the sum of its edges over pairs 0 to p.
  localparam INDEX_W = 8;

  wire [  LIFT-1:0] syndrome       [0:ROWS-1];
  wire [  LIFT-1:0] partial_at_row [0:ROWS-1];
  wire [PAIR_W-1:0] pairs_of_row   [0:ROWS-1];
  reg  [PAIR_W-1:0] done_pair;

  genvar row;
  genvar pair;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [LIFT-1:0] partial[0:PAIRS-1];
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        wire used_a;
        wire used_b;
        wire [COL_W-1:0] column_a;
        wire [COL_W-1:0] column_b;
        wire [WORD_W-1:0] word_a;
        wire [WORD_W-1:0] word_b;
        wire [`NYK_SHIFT_W-1:0] shift_a;
        wire [`NYK_SHIFT_W-1:0] shift_b;
        wire [PAIR_W-1:0] pairs;
        nyk_code_table #(
            .LIFT(LIFT)
        ) u_table (
            .row           (row[`NYK_ROW_W-1:0]),
            .pair          (pair[PAIR_W-1:0]),
            .write_position({PAIR_W{1'b0}}),
            .column        ({COL_W{1'b0}}),
            .row_pairs     (pairs),
            .row_degree    (),
            .pair_used_a   (used_a),
            .pair_used_b   (used_b),
            .pair_column_a (column_a),
            .pair_column_b (column_b),
            .pair_word_a   (word_a),
            .pair_word_b   (word_b),
            .pair_shift_a  (shift_a),
            .pair_shift_b  (shift_b),
            .write_pair    (),
            .column_bank   (),
            .column_word   ()
        );
        wire [LIFT_W-1:0] amount_a = shift_a[LIFT_W-1:0] - rotation_of[column_a*LIFT_W+:LIFT_W];
        wire [LIFT_W-1:0] amount_b = shift_b[LIFT_W-1:0] - rotation_of[column_b*LIFT_W+:LIFT_W];
        wire [2*LIFT-1:0] twice_a = {2{stored_a[word_a*LIFT+:LIFT]}} >> amount_a;
        wire [2*LIFT-1:0] twice_b = {2{stored_b[word_b*LIFT+:LIFT]}} >> amount_b;
        wire [LIFT-1:0] bits_a = twice_a[LIFT-1:0];
        wire [LIFT-1:0] bits_b = twice_b[LIFT-1:0];
        wire [LIFT-1:0] pair_bits = ((pair < pairs && used_a) ? bits_a : {LIFT{1'b0}}) ^
            ((pair < pairs && used_b) ? bits_b : {LIFT{1'b0}});
        if (pair == 0) begin : g_first
          assign partial[pair] = pair_bits;
          assign pairs_of_row[row] = pairs;
        end else begin : g_next
          assign partial[pair] = partial[pair-1] ^ pair_bits;
        end
      end
      assign syndrome[row] = partial[PAIRS-1];
      assign partial_at_row[row] = partial[done_pair];
    end
  endgenerate

  // POSITION IN THE CHECK
  // The engine requests one pair a cycle from check_start, rows in order and
  // pairs in order. A pair requested elapsed = n cycles after check_start is in
  // syndrome_reg from n + 6, and check_done follows the last pair by 6 cycles.
  localparam LATENCY = 6;

  reg  [INDEX_W-1:0] elapsed;
  reg  [INDEX_W-1:0] row_first     [0:ROWS];
  reg  [INDEX_W-1:0] total;
  reg  [`NYK_ROW_W-1:0] issue_row;
  reg  [PAIR_W-1:0] issue_pair;
  reg  [`NYK_ROW_W-1:0] done_row;
  reg  [INDEX_W-1:0] done_index;
  reg                done_valid;
  reg                expected_flag;
  reg                flag_so_far;
  wire [`NYK_ROW_W-1:0] last_row = `NYK_CORE_ROWS - 1 + rate;

  always @(posedge clk) begin
    if (phase == 2'd0) elapsed <= {INDEX_W{1'b0}};
    else if (elapsed != {INDEX_W{1'b1}}) elapsed <= elapsed + 1'b1;
  end

  integer r;
  always @(*) begin
    row_first[0] = {INDEX_W{1'b0}};
    for (r = 0; r < ROWS; r = r + 1)
      row_first[r+1] = row_first[r] + {{(INDEX_W - PAIR_W) {1'b0}}, pairs_of_row[r]};
    total = row_first[last_row+1];

    issue_row = {`NYK_ROW_W{1'b0}};
    for (r = 1; r < ROWS; r = r + 1) if (elapsed >= row_first[r]) issue_row = r;
    issue_pair = elapsed - row_first[issue_row];

    done_index = elapsed - LATENCY;
    done_valid = elapsed >= LATENCY && done_index < total;
    done_row = {`NYK_ROW_W{1'b0}};
    for (r = 1; r < ROWS; r = r + 1) if (done_index >= row_first[r]) done_row = r;
    done_pair = done_index - row_first[done_row];

    expected_flag = 1'b0;
    flag_so_far = 1'b0;
    for (r = 0; r < ROWS; r = r + 1) begin
      if (r <= last_row && syndrome[r] != {LIFT{1'b0}}) begin
        expected_flag = 1'b1;
        if (row_first[r+1] + LATENCY - 1 <= elapsed) flag_so_far = 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!rst && check_done) assert (check_uncorrectable == expected_flag);
    if (!rst) assert (check_done == (phase == 2'd2 && elapsed == total + LATENCY));
  end

  // STRENGTHENING
  // The sequencer, the row syndrome and the flag are tied to the position in
  // the check. The pipeline between them fills within the induction depth.
  always @(*) begin
    assert (phase != 2'd3);
    if (phase != 2'd0) assert ((phase == 2'd2) == (elapsed != {INDEX_W{1'b0}}));
    if (phase == 2'd1) begin
      assert (!dut.busy_reg && !dut.uncorrectable_reg && !chk_rd_valid);
      assert (!dut.valid_reg[2] && !dut.valid_reg[3] && !dut.valid_reg[4]);
      assert (!dut.valid_reg[5] && !dut.valid_reg[6]);
    end
    if (phase == 2'd2) begin
      assert (dut.rate_reg == rate);
      assert (dut.busy_reg == (elapsed < total));
      if (dut.busy_reg) assert (dut.row_reg == issue_row && dut.pair_reg == issue_pair);
      if (done_valid) assert (dut.syndrome_reg == partial_at_row[done_row]);
      assert (dut.uncorrectable_reg == flag_so_far);
    end
  end

endmodule
