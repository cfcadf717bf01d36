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
    assume (rate <= `RATE_LIMIT);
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
  // check lane i of an edge with shift s sees bit (i + s) mod Z.
  reg [LIFT-1:0] syndrome[0:ROWS-1];
  reg            expected_flag;

  genvar row;
  genvar pair;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [LIFT-1:0] edge_bits[0:2*PAIRS-1];
      wire [`NYK_PAIR_W-1:0] row_pairs;
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        wire used_a;
        wire used_b;
        wire [COL_W-1:0] column_a;
        wire [COL_W-1:0] column_b;
        wire [WORD_W-1:0] word_a;
        wire [WORD_W-1:0] word_b;
        wire [`NYK_SHIFT_W-1:0] shift_a;
        wire [`NYK_SHIFT_W-1:0] shift_b;
        wire [`NYK_PAIR_W-1:0] pairs;
        nyk_code_table #(
            .LIFT(LIFT)
        ) u_table (
            .row           (row[`NYK_ROW_W-1:0]),
            .pair          (pair[`NYK_PAIR_W-1:0]),
            .write_position({`NYK_PAIR_W{1'b0}}),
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
        if (pair == 0) begin : g_count
          assign row_pairs = pairs;
        end
        reg [LIFT-1:0] bits_a;
        reg [LIFT-1:0] bits_b;
        integer i;
        always @(*) begin
          for (i = 0; i < LIFT; i = i + 1) begin
            bits_a[i] = stored_a[word_a*LIFT+(i+shift_a-rotation_of[column_a*LIFT_W+:LIFT_W])%LIFT];
            bits_b[i] = stored_b[word_b*LIFT+(i+shift_b-rotation_of[column_b*LIFT_W+:LIFT_W])%LIFT];
          end
        end
        assign edge_bits[2*pair] = (pair < row_pairs && used_a) ? bits_a : {LIFT{1'b0}};
        assign edge_bits[2*pair+1] = (pair < row_pairs && used_b) ? bits_b : {LIFT{1'b0}};
      end
    end
  endgenerate

  integer r;
  integer e;
  always @(*) begin
    expected_flag = 1'b0;
    for (r = 0; r < ROWS; r = r + 1) syndrome[r] = {LIFT{1'b0}};
    for (e = 0; e < 2 * PAIRS; e = e + 1) begin
      syndrome[0] = syndrome[0] ^ g_row[0].edge_bits[e];
      syndrome[1] = syndrome[1] ^ g_row[1].edge_bits[e];
      syndrome[2] = syndrome[2] ^ g_row[2].edge_bits[e];
      syndrome[3] = syndrome[3] ^ g_row[3].edge_bits[e];
      syndrome[4] = syndrome[4] ^ g_row[4].edge_bits[e];
      syndrome[5] = syndrome[5] ^ g_row[5].edge_bits[e];
      syndrome[6] = syndrome[6] ^ g_row[6].edge_bits[e];
      syndrome[7] = syndrome[7] ^ g_row[7].edge_bits[e];
      syndrome[8] = syndrome[8] ^ g_row[8].edge_bits[e];
      syndrome[9] = syndrome[9] ^ g_row[9].edge_bits[e];
      syndrome[10] = syndrome[10] ^ g_row[10].edge_bits[e];
      syndrome[11] = syndrome[11] ^ g_row[11].edge_bits[e];
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      if (r <= `NYK_CORE_ROWS - 1 + rate && syndrome[r] != {LIFT{1'b0}}) expected_flag = 1'b1;
    end
  end

  // PROPERTIES
  // The check at rate 0 ends 44 cycles after check_start, so the run must see
  // check_done and the flag is compared there.
  localparam CHECK_END = 44;
  reg       finished = 1'b0;
  reg [7:0] since_start = 8'd0;

  always @(posedge clk) begin
    if (check_done && !rst) finished <= 1'b1;
    if (phase == 2'd2 && since_start != 8'hFF) since_start <= since_start + 8'd1;
  end

  always @(*) begin
    if (!rst && check_done) assert (check_uncorrectable == expected_flag);
    if (since_start >= CHECK_END) assert (finished || check_done);
  end

endmodule
