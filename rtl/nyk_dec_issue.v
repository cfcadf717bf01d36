// Issue stage: row sequencing per frame, scoreboard, EDF pick and lane choice.
`include "nyk_defs.vh"

module nyk_dec_issue #(
    parameter LIFT = `NYK_LIFT,
    parameter ENTRY_W = 3,
    parameter QADDR_W = 5
) (
    input wire clk,
    input wire rst,

    // FRAMES
    input  wire [            `NYK_BUFFERS-1:0] decode_active,
    input  wire [            `NYK_BUFFERS-1:0] decode_start,
    input  wire [`NYK_BUFFERS*`NYK_RATE_W-1:0] decode_rate,
    input  wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot,
    input  wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_age,
    input  wire [            `NYK_BUFFERS-1:0] may_issue,
    input  wire [            `NYK_BUFFERS-1:0] frame_busy,
    input  wire [            `NYK_BUFFERS-1:0] frame_lane,
    output wire [            `NYK_BUFFERS-1:0] issue_finished,

    // LANE STATUS
    input wire [    `NYK_WR_LANES*ENTRY_W-1:0] lane_tail_entry,
    input wire [    `NYK_WR_LANES*QADDR_W-1:0] lane_q_tail,
    input wire [`NYK_WR_LANES*(QADDR_W+1)-1:0] lane_q_free,
    input wire [            `NYK_WR_LANES-1:0] lane_rows_full,

    // COMMITS
    input wire [              `NYK_WR_LANES-1:0] commit_valid,
    input wire [`NYK_WR_LANES*`NYK_BUF_ID_W-1:0] commit_buffer,
    input wire [              `NYK_WR_LANES-1:0] commit_used_a,
    input wire [              `NYK_WR_LANES-1:0] commit_used_b,
    input wire [   `NYK_WR_LANES*`NYK_COL_W-1:0] commit_column_a,
    input wire [   `NYK_WR_LANES*`NYK_COL_W-1:0] commit_column_b,

    // READ REQUEST
    output reg                     dec_rd_valid,
    output reg [`NYK_BUF_ID_W-1:0] dec_rd_buffer,
    output reg [  `NYK_WORD_W-1:0] dec_rd_word_a,
    output reg [  `NYK_WORD_W-1:0] dec_rd_word_b,

    // ISSUED PAIR
    output reg [ `NYK_SLOT_W-1:0] issue_slot,
    output reg [  `NYK_ROW_W-1:0] issue_row,
    output reg [ `NYK_PAIR_W-1:0] issue_pair,
    output reg                    issue_first,
    output reg                    issue_last,
    output reg                    issue_lane,
    output reg [     ENTRY_W-1:0] issue_entry,
    output reg [     QADDR_W-1:0] issue_q_address,
    output reg                    issue_used_a,
    output reg                    issue_used_b,
    output reg [`NYK_SHIFT_W-1:0] issue_shift_a,
    output reg [`NYK_SHIFT_W-1:0] issue_shift_b,
    output reg [  `NYK_COL_W-1:0] issue_column_a,
    output reg [  `NYK_COL_W-1:0] issue_column_b,

    // ROW QUEUE
    output wire [`NYK_WR_LANES-1:0] alloc_valid,
    output wire [`NYK_BUF_ID_W-1:0] alloc_buffer,
    output wire [   `NYK_ROW_W-1:0] alloc_row,
    output wire [  `NYK_PAIR_W-1:0] alloc_pairs,
    output wire                     alloc_last_of_iteration,
    output wire [`NYK_WR_LANES-1:0] abort_valid,
    output wire [      ENTRY_W-1:0] abort_entry
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam LANES = `NYK_WR_LANES;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam SLOT_W = `NYK_SLOT_W;
  localparam ROW_W = `NYK_ROW_W;
  localparam PAIR_W = `NYK_PAIR_W;
  localparam COL_W = `NYK_COL_W;
  localparam COLS = `NYK_BASE_COLS;
  localparam PENDING_W = $clog2(BUFFERS * COLS);
  localparam [PENDING_W-1:0] PENDING_STRIDE = COLS;
  localparam WORD_W = `NYK_WORD_W;
  localparam SHIFT_W = `NYK_SHIFT_W;
  localparam EDGE_W = `NYK_EDGE_W;
  localparam ITER_W = `NYK_ITER_W;
  localparam [ITER_W-1:0] LAST_ITERATION = `NYK_ITER_MAX - 1;
  localparam [ROW_W-1:0] CORE_ROWS = `NYK_CORE_ROWS;
  localparam [ROW_W-1:0] FIRST_GROUP_END = 7;

  integer                       b;
  integer                       c;
  integer                       l;

  // CANDIDATES
  // Each frame holds the next pair it would issue, with its table fields
  // already looked up.
  reg     [  BUFFERS*ROW_W-1:0] cand_row_reg;
  reg     [ BUFFERS*PAIR_W-1:0] cand_pair_reg;
  reg     [ BUFFERS*ITER_W-1:0] cand_iteration_reg;
  reg     [ BUFFERS*PAIR_W-1:0] cand_pairs_reg;
  reg     [        BUFFERS-1:0] cand_used_a_reg;
  reg     [        BUFFERS-1:0] cand_used_b_reg;
  reg     [  BUFFERS*COL_W-1:0] cand_column_a_reg;
  reg     [  BUFFERS*COL_W-1:0] cand_column_b_reg;
  reg     [ BUFFERS*WORD_W-1:0] cand_word_a_reg;
  reg     [ BUFFERS*WORD_W-1:0] cand_word_b_reg;
  reg     [BUFFERS*SHIFT_W-1:0] cand_shift_a_reg;
  reg     [BUFFERS*SHIFT_W-1:0] cand_shift_b_reg;
  reg     [        BUFFERS-1:0] cand_last_of_row_reg;
  reg     [        BUFFERS-1:0] cand_last_of_group_reg;
  reg     [        BUFFERS-1:0] cand_last_of_iteration_reg;
  reg     [        BUFFERS-1:0] finished_reg;

  wire    [  BUFFERS*ROW_W-1:0] next_row;
  wire    [ BUFFERS*PAIR_W-1:0] next_pair;
  wire    [ BUFFERS*ITER_W-1:0] next_iteration;
  wire    [        BUFFERS-1:0] next_finishes;
  wire    [ BUFFERS*PAIR_W-1:0] next_pairs;
  wire    [        BUFFERS-1:0] next_used_a;
  wire    [        BUFFERS-1:0] next_used_b;
  wire    [  BUFFERS*COL_W-1:0] next_column_a;
  wire    [  BUFFERS*COL_W-1:0] next_column_b;
  wire    [ BUFFERS*WORD_W-1:0] next_word_a;
  wire    [ BUFFERS*WORD_W-1:0] next_word_b;
  wire    [BUFFERS*SHIFT_W-1:0] next_shift_a;
  wire    [BUFFERS*SHIFT_W-1:0] next_shift_b;
  wire    [        BUFFERS-1:0] next_last_of_row;
  wire    [        BUFFERS-1:0] next_last_of_group;
  wire    [        BUFFERS-1:0] next_last_of_iteration;

  assign issue_finished = finished_reg;

  genvar g;
  generate
    for (g = 0; g < BUFFERS; g = g + 1) begin : g_candidate
      wire [ROW_W-1:0] row = cand_row_reg[g*ROW_W+:ROW_W];
      wire [PAIR_W-1:0] pair = cand_pair_reg[g*PAIR_W+:PAIR_W];
      wire [ITER_W-1:0] iteration = cand_iteration_reg[g*ITER_W+:ITER_W];
      wire [ROW_W-1:0] last_row = CORE_ROWS - 1'b1 + decode_rate[g*RATE_W+:RATE_W];

      // Successor in row order, wrapping to row 0 of the next iteration.
      wire [ ROW_W-1:0] step_row = !cand_last_of_row_reg[g] ? row :
          !cand_last_of_iteration_reg[g] ? row + 1'b1 : {ROW_W{1'b0}};
      wire [PAIR_W-1:0] step_pair = !cand_last_of_row_reg[g] ? pair + 1'b1 : {PAIR_W{1'b0}};
      wire [ROW_W-1:0] lookup_row = decode_start[g] ? {ROW_W{1'b0}} : step_row;
      wire [PAIR_W-1:0] lookup_pair = decode_start[g] ? {PAIR_W{1'b0}} : step_pair;
      wire [PAIR_W-1:0] pairs;
      (* unused *) wire [EDGE_W-1:0] unused_degree;
      (* unused *) wire [PAIR_W-1:0] unused_write_pair;
      (* unused *) wire unused_bank;
      (* unused *) wire [WORD_W-1:0] unused_word;

      nyk_code_table #(
          .LIFT(LIFT)
      ) u_table (
          .row           (lookup_row),
          .pair          (lookup_pair),
          .write_position({PAIR_W{1'b0}}),
          .column        ({COL_W{1'b0}}),
          .row_pairs     (pairs),
          .row_degree    (unused_degree),
          .pair_used_a   (next_used_a[g]),
          .pair_used_b   (next_used_b[g]),
          .pair_column_a (next_column_a[g*COL_W+:COL_W]),
          .pair_column_b (next_column_b[g*COL_W+:COL_W]),
          .pair_word_a   (next_word_a[g*WORD_W+:WORD_W]),
          .pair_word_b   (next_word_b[g*WORD_W+:WORD_W]),
          .pair_shift_a  (next_shift_a[g*SHIFT_W+:SHIFT_W]),
          .pair_shift_b  (next_shift_b[g*SHIFT_W+:SHIFT_W]),
          .write_pair    (unused_write_pair),
          .column_bank   (unused_bank),
          .column_word   (unused_word)
      );

      wire row_ends = lookup_pair + 1'b1 == pairs;

      assign next_row[g*ROW_W+:ROW_W] = lookup_row;
      assign next_pair[g*PAIR_W+:PAIR_W] = lookup_pair;
      assign next_iteration[g*ITER_W+:ITER_W] = decode_start[g] ? {ITER_W{1'b0}} :
          (cand_last_of_iteration_reg[g] ? iteration + 1'b1 : iteration);
      assign next_finishes[g] = cand_last_of_iteration_reg[g] && iteration == LAST_ITERATION;
      assign next_pairs[g*PAIR_W+:PAIR_W] = pairs;
      assign next_last_of_row[g] = row_ends;
      assign next_last_of_iteration[g] = row_ends && lookup_row == last_row;
      assign next_last_of_group[g] = row_ends &&
          (lookup_row < CORE_ROWS || lookup_row == FIRST_GROUP_END || lookup_row == last_row);
    end
  endgenerate

  // SCOREBOARD
  // A column is pending from the issue of the pair that reads it until the
  // write-back of that pair commits, one cycle before the write lands.
  reg [BUFFERS*COLS-1:0] pending_reg;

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

  function [PENDING_W-1:0] pending_index;
    input [ID_W-1:0] buffer;
    input [COL_W-1:0] column;
    begin
      pending_index = {{(PENDING_W - ID_W) {1'b0}}, buffer} * PENDING_STRIDE +
          {{(PENDING_W - COL_W) {1'b0}}, column};
    end
  endfunction

  // HAZARD LOOKUP
  // The scoreboard bit of each candidate column is looked up one cycle ahead,
  // both for the candidate as it stands and for its successor, so that the
  // issue decision starts from a flop. The choice between the two follows the
  // same issue that advances the candidate.
  reg  [BUFFERS*COLS-1:0] committed;
  reg  [     BUFFERS-1:0] hazard_reg;
  reg  [     BUFFERS-1:0] hazard_hold;
  reg  [     BUFFERS-1:0] hazard_step;

  always @(*) begin
    committed = {(BUFFERS * COLS) {1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (commit_valid[l]) begin
        if (commit_used_a[l])
          committed[pending_index(
              commit_buffer[l*ID_W+:ID_W], commit_column_a[l*COL_W+:COL_W]
          )] = 1'b1;
        if (commit_used_b[l])
          committed[pending_index(
              commit_buffer[l*ID_W+:ID_W], commit_column_b[l*COL_W+:COL_W]
          )] = 1'b1;
      end
    end
  end

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin : p_hazard
      reg [COLS-1:0] kept;
      reg [COLS-1:0] issued;
      kept = pending_reg[b*COLS+:COLS] & ~committed[b*COLS+:COLS];
      issued = ({{(COLS - 1) {1'b0}}, cand_used_a_reg[b]} << cand_column_a_reg[b*COL_W+:COL_W]) |
          ({{(COLS - 1) {1'b0}}, cand_used_b_reg[b]} << cand_column_b_reg[b*COL_W+:COL_W]);
      hazard_hold[b] = (cand_used_a_reg[b] & column_bit(kept, cand_column_a_reg[b*COL_W+:COL_W])) |
          (cand_used_b_reg[b] & column_bit(kept, cand_column_b_reg[b*COL_W+:COL_W]));
      hazard_step[b] = (next_used_a[b] & column_bit(kept | issued, next_column_a[b*COL_W+:COL_W])) |
          (next_used_b[b] & column_bit(kept | issued, next_column_b[b*COL_W+:COL_W]));
    end
  end

  // LANES
  wire [  QADDR_W:0] q_free_0 = lane_q_free[0+:QADDR_W+1];
  wire [  QADDR_W:0] q_free_1 = lane_q_free[QADDR_W+1+:QADDR_W+1];
  wire               preferred_lane = q_free_1 > q_free_0;

  // GROUP STATE
  reg                in_group_reg;
  reg  [   ID_W-1:0] active_reg;
  reg                open_row_reg;
  reg                open_lane_reg;
  reg  [ENTRY_W-1:0] open_entry_reg;
  reg  [QADDR_W-1:0] open_q_base_reg;

  // READINESS
  reg  [BUFFERS-1:0] ready;
  reg  [BUFFERS-1:0] lane_of;

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin : p_ready
      reg room;
      reg room_0;
      reg room_1;
      reg first;
      reg [QADDR_W:0] pairs;
      lane_of[b] = frame_busy[b] ? frame_lane[b] : preferred_lane;
      first = cand_pair_reg[b*PAIR_W+:PAIR_W] == {PAIR_W{1'b0}};
      pairs = {{(QADDR_W + 1 - PAIR_W) {1'b0}}, cand_pairs_reg[b*PAIR_W+:PAIR_W]};
      room_0 = q_free_0 >= pairs && !lane_rows_full[0];
      room_1 = q_free_1 >= pairs && !lane_rows_full[1];
      room = !first || (lane_of[b] ? room_1 : room_0);
      ready[b] = decode_active[b] & may_issue[b] & !finished_reg[b] & !hazard_reg[b] & room;
    end
  end

  // EDF PICK
  // Inside a group the active frame keeps the issue slot and stalls on its own
  // hazards. At a group boundary the ready frame with the earliest deadline
  // (lowest age) wins.
  reg [BUFFERS-1:0] earliest;

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      earliest[b] = ready[b];
      for (c = 0; c < BUFFERS; c = c + 1) begin
        if (c != b && ready[c] &&
            (decode_age[c*SLOT_W+:SLOT_W] < decode_age[b*SLOT_W+:SLOT_W] ||
             (decode_age[c*SLOT_W+:SLOT_W] == decode_age[b*SLOT_W+:SLOT_W] && c < b)))
          earliest[b] = 1'b0;
      end
    end
  end

  reg [ID_W-1:0] earliest_id;

  always @(*) begin
    earliest_id = {ID_W{1'b0}};
    for (b = BUFFERS - 1; b >= 0; b = b - 1) begin
      if (earliest[b]) earliest_id = b[ID_W-1:0];
    end
  end

  wire [ID_W-1:0] select = in_group_reg ? active_reg : earliest_id;
  wire go = in_group_reg ? ready[active_reg] : |ready;
  wire stop_group = in_group_reg && !(decode_active[active_reg] && may_issue[active_reg]);
  wire abort = stop_group && open_row_reg;

  // SELECTED PAIR
  reg [ROW_W-1:0] sel_row;
  reg [PAIR_W-1:0] sel_pair;
  reg [PAIR_W-1:0] sel_pairs;
  reg [WORD_W-1:0] sel_word_a;
  reg [WORD_W-1:0] sel_word_b;
  reg [SLOT_W-1:0] sel_slot;
  reg [SHIFT_W-1:0] sel_shift_a;
  reg [SHIFT_W-1:0] sel_shift_b;
  reg [COL_W-1:0] sel_column_a;
  reg [COL_W-1:0] sel_column_b;
  reg [ROW_W-1:0] sel_last_row;

  always @(*) begin
    sel_row      = {ROW_W{1'b0}};
    sel_pair     = {PAIR_W{1'b0}};
    sel_pairs    = {PAIR_W{1'b0}};
    sel_word_a   = {WORD_W{1'b0}};
    sel_word_b   = {WORD_W{1'b0}};
    sel_slot     = {SLOT_W{1'b0}};
    sel_shift_a  = {SHIFT_W{1'b0}};
    sel_shift_b  = {SHIFT_W{1'b0}};
    sel_column_a = {COL_W{1'b0}};
    sel_column_b = {COL_W{1'b0}};
    sel_last_row = {ROW_W{1'b0}};
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (select == b[ID_W-1:0]) begin
        sel_row      = cand_row_reg[b*ROW_W+:ROW_W];
        sel_pair     = cand_pair_reg[b*PAIR_W+:PAIR_W];
        sel_pairs    = cand_pairs_reg[b*PAIR_W+:PAIR_W];
        sel_word_a   = cand_word_a_reg[b*WORD_W+:WORD_W];
        sel_word_b   = cand_word_b_reg[b*WORD_W+:WORD_W];
        sel_slot     = decode_slot[b*SLOT_W+:SLOT_W];
        sel_shift_a  = cand_shift_a_reg[b*SHIFT_W+:SHIFT_W];
        sel_shift_b  = cand_shift_b_reg[b*SHIFT_W+:SHIFT_W];
        sel_column_a = cand_column_a_reg[b*COL_W+:COL_W];
        sel_column_b = cand_column_b_reg[b*COL_W+:COL_W];
        sel_last_row = CORE_ROWS - 1'b1 + decode_rate[b*RATE_W+:RATE_W];
      end
    end
  end

  wire sel_first = sel_pair == {PAIR_W{1'b0}};
  wire sel_last = cand_last_of_row_reg[select];
  wire sel_lane = sel_first ? lane_of[select] : open_lane_reg;
  wire [ENTRY_W-1:0] lane_tail = sel_lane ? lane_tail_entry[ENTRY_W+:ENTRY_W] :
      lane_tail_entry[0+:ENTRY_W];
  wire [QADDR_W-1:0] lane_q_base = sel_lane ? lane_q_tail[QADDR_W+:QADDR_W] :
      lane_q_tail[0+:QADDR_W];
  wire [ENTRY_W-1:0] sel_entry = sel_first ? lane_tail : open_entry_reg;
  wire [QADDR_W-1:0] sel_q_base = sel_first ? lane_q_base : open_q_base_reg;
  wire allocate = go & sel_first;

  assign alloc_valid = {allocate & sel_lane, allocate & !sel_lane};
  assign alloc_buffer = select;
  assign alloc_row = sel_row;
  assign alloc_pairs = sel_pairs;
  assign alloc_last_of_iteration = sel_row == sel_last_row;
  assign abort_valid = {abort & open_lane_reg, abort & !open_lane_reg};
  assign abort_entry = open_entry_reg;

  // ISSUE REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      dec_rd_valid <= 1'b0;
      in_group_reg <= 1'b0;
      active_reg   <= {ID_W{1'b0}};
      open_row_reg <= 1'b0;
    end else begin
      dec_rd_valid <= go;
      if (go) begin
        in_group_reg <= !cand_last_of_group_reg[select];
        active_reg   <= select;
        open_row_reg <= !sel_last;
      end else if (stop_group) begin
        in_group_reg <= 1'b0;
        open_row_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (go && sel_first) begin
      open_lane_reg   <= sel_lane;
      open_entry_reg  <= sel_entry;
      open_q_base_reg <= sel_q_base;
    end
  end

  always @(posedge clk) begin
    dec_rd_buffer   <= select;
    dec_rd_word_a   <= sel_word_a;
    dec_rd_word_b   <= sel_word_b;
    issue_slot      <= sel_slot;
    issue_row       <= sel_row;
    issue_pair      <= sel_pair;
    issue_first     <= sel_first;
    issue_last      <= sel_last;
    issue_lane      <= sel_lane;
    issue_entry     <= sel_entry;
    issue_q_address <= sel_q_base + {{(QADDR_W - PAIR_W) {1'b0}}, sel_pair};
    issue_used_a    <= cand_used_a_reg[select];
    issue_used_b    <= cand_used_b_reg[select];
    issue_shift_a   <= sel_shift_a;
    issue_shift_b   <= sel_shift_b;
    issue_column_a  <= sel_column_a;
    issue_column_b  <= sel_column_b;
  end

  // CANDIDATE UPDATE
  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (decode_start[b] || (go && select == b[ID_W-1:0])) begin
        cand_row_reg[b*ROW_W+:ROW_W]         <= next_row[b*ROW_W+:ROW_W];
        cand_pair_reg[b*PAIR_W+:PAIR_W]      <= next_pair[b*PAIR_W+:PAIR_W];
        cand_iteration_reg[b*ITER_W+:ITER_W] <= next_iteration[b*ITER_W+:ITER_W];
        cand_pairs_reg[b*PAIR_W+:PAIR_W]     <= next_pairs[b*PAIR_W+:PAIR_W];
        cand_used_a_reg[b]                   <= next_used_a[b];
        cand_used_b_reg[b]                   <= next_used_b[b];
        cand_column_a_reg[b*COL_W+:COL_W]    <= next_column_a[b*COL_W+:COL_W];
        cand_column_b_reg[b*COL_W+:COL_W]    <= next_column_b[b*COL_W+:COL_W];
        cand_word_a_reg[b*WORD_W+:WORD_W]    <= next_word_a[b*WORD_W+:WORD_W];
        cand_word_b_reg[b*WORD_W+:WORD_W]    <= next_word_b[b*WORD_W+:WORD_W];
        cand_shift_a_reg[b*SHIFT_W+:SHIFT_W] <= next_shift_a[b*SHIFT_W+:SHIFT_W];
        cand_shift_b_reg[b*SHIFT_W+:SHIFT_W] <= next_shift_b[b*SHIFT_W+:SHIFT_W];
        cand_last_of_row_reg[b]              <= next_last_of_row[b];
        cand_last_of_group_reg[b]            <= next_last_of_group[b];
        cand_last_of_iteration_reg[b]        <= next_last_of_iteration[b];
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (rst || decode_start[b]) hazard_reg[b] <= 1'b0;
      else if (go && select == b[ID_W-1:0]) hazard_reg[b] <= hazard_step[b];
      else hazard_reg[b] <= hazard_hold[b];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      finished_reg <= {BUFFERS{1'b1}};
      pending_reg  <= {(BUFFERS * COLS) {1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (commit_valid[l]) begin
          if (commit_used_a[l])
            pending_reg[pending_index(
                commit_buffer[l*ID_W+:ID_W], commit_column_a[l*COL_W+:COL_W]
            )] <= 1'b0;
          if (commit_used_b[l])
            pending_reg[pending_index(
                commit_buffer[l*ID_W+:ID_W], commit_column_b[l*COL_W+:COL_W]
            )] <= 1'b0;
        end
      end

      // The bit to set comes from each frame's own candidate registers, so that
      // only the late issue decision gates it and no index sum follows it.
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (go && select == b[ID_W-1:0]) begin
          if (cand_used_a_reg[b])
            pending_reg[pending_index(b[ID_W-1:0], cand_column_a_reg[b*COL_W+:COL_W])] <= 1'b1;
          if (cand_used_b_reg[b])
            pending_reg[pending_index(b[ID_W-1:0], cand_column_b_reg[b*COL_W+:COL_W])] <= 1'b1;
        end
      end
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (decode_start[b]) begin
          pending_reg[b*COLS+:COLS] <= {COLS{1'b0}};
          finished_reg[b]           <= 1'b0;
        end else if (go && select == b[ID_W-1:0] && next_finishes[b]) begin
          finished_reg[b] <= 1'b1;
        end
      end
    end
  end

endmodule
