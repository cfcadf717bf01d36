// Write-back lane: row queue, Q store, write-back pipeline and row checks.
`include "nyk_defs.vh"

module nyk_dec_lane #(
    parameter LIFT = `NYK_LIFT,
    parameter ENTRY_W = 3,
    parameter QADDR_W = 5,
    parameter WBMSG_W = 2 * `NYK_MAG_W + `NYK_EDGE_W + 1,
    parameter QWORD_W = 2 * (`NYK_POST_W + 1)
) (
    input wire clk,
    input wire rst,

    // FRAME STATE
    input wire [`NYK_BUFFERS-1:0] early_stopped,
    input wire [`NYK_BUFFERS-1:0] early_stop_enable,

    // ROW QUEUE
    input  wire                     alloc_valid,
    input  wire [`NYK_BUF_ID_W-1:0] alloc_buffer,
    input  wire [   `NYK_ROW_W-1:0] alloc_row,
    input  wire [  `NYK_PAIR_W-1:0] alloc_pairs,
    input  wire                     alloc_last_of_iteration,
    input  wire                     abort_valid,
    input  wire [      ENTRY_W-1:0] abort_entry,
    input  wire                     ready_valid,
    input  wire [      ENTRY_W-1:0] ready_entry,
    input  wire                     merge_valid,
    input  wire [      ENTRY_W-1:0] merge_entry,
    input  wire [ WBMSG_W*LIFT-1:0] merge_wb_message,
    output wire [      ENTRY_W-1:0] tail_entry,
    output wire [      QADDR_W-1:0] q_tail_address,
    output wire [        QADDR_W:0] q_free,
    output wire                     rows_full,

    // STORES
    input wire                    q_write_valid,
    input wire [     QADDR_W-1:0] q_write_address,
    input wire [QWORD_W*LIFT-1:0] q_write_data,
    input wire [QWORD_W*LIFT-1:0] q_previous_data,
    input wire                    result_valid,
    input wire [     ENTRY_W-1:0] result_entry,
    input wire [WBMSG_W*LIFT-1:0] result_wb_message,

    // POSTERIOR WRITE (control one cycle ahead of the data)
    output wire                        wr_valid,
    output wire [   `NYK_BUF_ID_W-1:0] wr_buffer,
    output wire                        wr_enable_a,
    output wire                        wr_enable_b,
    output wire [     `NYK_WORD_W-1:0] wr_word_a,
    output wire [     `NYK_WORD_W-1:0] wr_word_b,
    output reg  [`NYK_POST_W*LIFT-1:0] wr_post_a,
    output reg  [`NYK_POST_W*LIFT-1:0] wr_post_b,

    // COMMIT (one cycle ahead of the write)
    output wire                     commit_valid,
    output wire [`NYK_BUF_ID_W-1:0] commit_buffer,
    output wire                     commit_used_a,
    output wire                     commit_used_b,
    output wire [   `NYK_COL_W-1:0] commit_column_a,
    output wire [   `NYK_COL_W-1:0] commit_column_b,
    output wire [ `NYK_SHIFT_W-1:0] commit_shift_a,
    output wire [ `NYK_SHIFT_W-1:0] commit_shift_b,

    // ROW END
    output reg                      row_end_valid,
    output reg  [`NYK_BUF_ID_W-1:0] row_end_buffer,
    output reg                      row_end_first_row,
    output reg                      row_end_last_of_iteration,
    output reg                      row_end_squashed,
    output wire                     row_end_ok
);

  localparam ID_W = `NYK_BUF_ID_W;
  localparam ROW_W = `NYK_ROW_W;
  localparam PAIR_W = `NYK_PAIR_W;
  localparam COL_W = `NYK_COL_W;
  localparam WORD_W = `NYK_WORD_W;
  localparam SHIFT_W = `NYK_SHIFT_W;
  localparam EDGE_W = `NYK_EDGE_W;
  localparam MAG_W = `NYK_MAG_W;
  localparam POST_W = `NYK_POST_W;
  localparam ENTRIES = 1 << ENTRY_W;
  localparam Q_DEPTH = 1 << QADDR_W;
  localparam [POST_W-1:0] POST_MAX = `NYK_POST_MAX;
  localparam [POST_W-1:0] POST_MIN = ~POST_MAX + 1'b1;

  // Q word fields, low to high: Q and hard decision of bank A, then of bank B
  localparam Q_A_LSB = 0;
  localparam HARD_A_BIT = POST_W;
  localparam Q_B_LSB = POST_W + 1;
  localparam HARD_B_BIT = 2 * POST_W + 1;

  // Write-back message fields, low to high: min1, min2, idx, sign
  localparam MIN1_LSB = 0;
  localparam MIN2_LSB = MAG_W;
  localparam INDEX_LSB = 2 * MAG_W;
  localparam SIGN_BIT = WBMSG_W - 1;
  // Cycles a lane waits before the next row of a frame that may just have
  // converged, so that the decision is known when that row's first pair
  // reaches the write register.
  localparam GAP_W = 2;
  localparam GROUP_LANES = 8;
  localparam GROUPS = (LIFT + GROUP_LANES - 1) / GROUP_LANES;
  localparam [GAP_W-1:0] DECISION_GAP = 2;

  integer lane_index;
  integer check_index;

  function [POST_W-1:0] saturate;
    input [POST_W:0] value;
    begin
      if (!value[POST_W] && value[POST_W-1]) saturate = POST_MAX;
      else if (value[POST_W] && (!value[POST_W-1] || value[POST_W-1:0] == {1'b1, {(POST_W - 1) {1'b0}}}))
        saturate = POST_MIN;
      else saturate = value[POST_W-1:0];
    end
  endfunction

  // ROW QUEUE
  reg [ID_W-1:0] queue_buffer_reg[0:ENTRIES-1];
  reg [ROW_W-1:0] queue_row_reg[0:ENTRIES-1];
  reg [PAIR_W-1:0] queue_pairs_reg[0:ENTRIES-1];
  reg [QADDR_W-1:0] queue_q_base_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] queue_last_reg;
  reg [ENTRIES-1:0] queue_ready_reg;
  reg [ENTRIES-1:0] queue_squash_reg;
  reg [ENTRY_W-1:0] head_reg;
  reg [ENTRY_W-1:0] tail_reg;
  reg [ENTRY_W:0] count_reg;
  reg [QADDR_W-1:0] q_tail_reg;
  reg [QADDR_W:0] q_free_reg;
  reg [PAIR_W-1:0] position_reg;
  reg [GAP_W-1:0] gap_reg;
  reg [ID_W-1:0] gap_buffer_reg;

  wire [ID_W-1:0] head_buffer = queue_buffer_reg[head_reg];
  wire [ROW_W-1:0] head_row = queue_row_reg[head_reg];
  wire [PAIR_W-1:0] head_pairs = queue_pairs_reg[head_reg];
  wire head_last = queue_last_reg[head_reg];
  wire gap_blocks = (gap_reg != {GAP_W{1'b0}}) && (gap_buffer_reg == head_buffer);
  wire emit = (count_reg != {(ENTRY_W + 1) {1'b0}}) && queue_ready_reg[head_reg] && !gap_blocks;
  wire skip = queue_squash_reg[head_reg] | early_stopped[head_buffer];
  wire row_end = skip || (position_reg == head_pairs - 1'b1);
  wire pop = emit & row_end;
  wire [PAIR_W-1:0] write_pair;

  assign tail_entry = tail_reg;
  assign q_tail_address = q_tail_reg;
  assign q_free = q_free_reg;
  assign rows_full = count_reg[ENTRY_W];

  always @(posedge clk) begin
    if (alloc_valid) begin
      queue_buffer_reg[tail_reg] <= alloc_buffer;
      queue_row_reg[tail_reg]    <= alloc_row;
      queue_pairs_reg[tail_reg]  <= alloc_pairs;
      queue_q_base_reg[tail_reg] <= q_tail_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_last_reg   <= {ENTRIES{1'b0}};
      queue_ready_reg  <= {ENTRIES{1'b0}};
      queue_squash_reg <= {ENTRIES{1'b0}};
      head_reg         <= {ENTRY_W{1'b0}};
      tail_reg         <= {ENTRY_W{1'b0}};
      count_reg        <= {(ENTRY_W + 1) {1'b0}};
      q_tail_reg       <= {QADDR_W{1'b0}};
      q_free_reg       <= Q_DEPTH[QADDR_W:0];
      position_reg     <= {PAIR_W{1'b0}};
      gap_reg          <= {GAP_W{1'b0}};
      gap_buffer_reg   <= {ID_W{1'b0}};
    end else begin
      if (alloc_valid) begin
        queue_last_reg[tail_reg]   <= alloc_last_of_iteration;
        queue_ready_reg[tail_reg]  <= 1'b0;
        queue_squash_reg[tail_reg] <= 1'b0;
        tail_reg                   <= tail_reg + 1'b1;
        q_tail_reg                 <= q_tail_reg + {{(QADDR_W - PAIR_W) {1'b0}}, alloc_pairs};
      end
      if (ready_valid) queue_ready_reg[ready_entry] <= 1'b1;
      if (abort_valid) begin
        queue_ready_reg[abort_entry]  <= 1'b1;
        queue_squash_reg[abort_entry] <= 1'b1;
      end

      count_reg <= count_reg + {{ENTRY_W{1'b0}}, alloc_valid} - {{ENTRY_W{1'b0}}, pop};
      q_free_reg <= q_free_reg
          - (alloc_valid ? {{(QADDR_W + 1 - PAIR_W) {1'b0}}, alloc_pairs} : {(QADDR_W + 1) {1'b0}})
          + (pop ? {{(QADDR_W + 1 - PAIR_W) {1'b0}}, head_pairs} : {(QADDR_W + 1) {1'b0}});

      if (pop) begin
        head_reg     <= head_reg + 1'b1;
        position_reg <= {PAIR_W{1'b0}};
      end else if (emit) begin
        position_reg <= position_reg + 1'b1;
      end

      if (pop && !skip && head_last && early_stop_enable[head_buffer]) begin
        gap_reg        <= DECISION_GAP;
        gap_buffer_reg <= head_buffer;
      end else if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
    end
  end

  // WRITE-BACK STAGE 0: WRITE ORDER
  (* unused *)wire [ PAIR_W-1:0] unused_order_pairs;
  (* unused *)wire [ EDGE_W-1:0] unused_order_degree;
  (* unused *)wire               unused_order_used_a;
  (* unused *)wire               unused_order_used_b;
  (* unused *)wire [  COL_W-1:0] unused_order_column_a;
  (* unused *)wire [  COL_W-1:0] unused_order_column_b;
  (* unused *)wire [ WORD_W-1:0] unused_order_word_a;
  (* unused *)wire [ WORD_W-1:0] unused_order_word_b;
  (* unused *)wire [SHIFT_W-1:0] unused_order_shift_a;
  (* unused *)wire [SHIFT_W-1:0] unused_order_shift_b;
  (* unused *)wire               unused_order_bank;
  (* unused *)wire [ WORD_W-1:0] unused_order_word;

  nyk_code_table #(
      .LIFT(LIFT)
  ) u_write_order (
      .row           (head_row),
      .pair          ({PAIR_W{1'b0}}),
      .write_position(position_reg),
      .column        ({COL_W{1'b0}}),
      .row_pairs     (unused_order_pairs),
      .row_degree    (unused_order_degree),
      .pair_used_a   (unused_order_used_a),
      .pair_used_b   (unused_order_used_b),
      .pair_column_a (unused_order_column_a),
      .pair_column_b (unused_order_column_b),
      .pair_word_a   (unused_order_word_a),
      .pair_word_b   (unused_order_word_b),
      .pair_shift_a  (unused_order_shift_a),
      .pair_shift_b  (unused_order_shift_b),
      .write_pair    (write_pair),
      .column_bank   (unused_order_bank),
      .column_word   (unused_order_word)
  );

  reg               wb1_valid_reg;
  reg               wb1_write_reg;
  reg               wb1_first_reg;
  reg               wb1_row_end_reg;
  reg               wb1_last_reg;
  reg [   ID_W-1:0] wb1_buffer_reg;
  reg [  ROW_W-1:0] wb1_row_reg;
  reg [ PAIR_W-1:0] wb1_pair_reg;
  reg [QADDR_W-1:0] wb1_q_address_reg;
  reg [ENTRY_W-1:0] wb1_entry_reg;

  always @(posedge clk) begin
    if (rst) wb1_valid_reg <= 1'b0;
    else wb1_valid_reg <= emit;
    wb1_write_reg     <= !skip;
    wb1_first_reg     <= position_reg == {PAIR_W{1'b0}};
    wb1_row_end_reg   <= row_end;
    wb1_last_reg      <= head_last;
    wb1_buffer_reg    <= head_buffer;
    wb1_row_reg       <= head_row;
    wb1_pair_reg      <= write_pair;
    wb1_q_address_reg <= queue_q_base_reg[head_reg] + {{(QADDR_W - PAIR_W) {1'b0}}, write_pair};
    wb1_entry_reg     <= head_reg;
  end

  // The row's new message is read once, with its first pair, and a row's
  // result is written while its last pair merges. A row that reaches
  // write-back within a cycle of that merge takes the message from the
  // check-node lanes instead, because the read returns the old word.
  wire [WBMSG_W*LIFT-1:0] message_read_data;

  nyk_ram_1r1w #(
      .WIDTH (WBMSG_W * LIFT),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_message_queue (
      .clk      (clk),
      .rd_enable(emit & !skip & (position_reg == {PAIR_W{1'b0}})),
      .rd_addr  (head_reg),
      .rd_data  (message_read_data),
      .wr_enable(merge_valid),
      .wr_addr  (merge_entry),
      .wr_data  (merge_wb_message)
  );

  // WRITE-BACK STAGE 1: STORE READS AND PAIR LOOKUP
  wire [QWORD_W*LIFT-1:0] q_read_data;
  wire                    pair_used_a;
  wire                    pair_used_b;
  wire [       COL_W-1:0] pair_column_a;
  wire [       COL_W-1:0] pair_column_b;
  wire [      WORD_W-1:0] pair_word_a;
  wire [      WORD_W-1:0] pair_word_b;
  wire [     SHIFT_W-1:0] pair_shift_a;
  wire [     SHIFT_W-1:0] pair_shift_b;
  (* unused *)wire [      PAIR_W-1:0] unused_pair_pairs;
  (* unused *)wire [      EDGE_W-1:0] unused_pair_degree;
  (* unused *)wire [      PAIR_W-1:0] unused_pair_write_pair;
  (* unused *)wire                    unused_pair_bank;
  (* unused *)wire [      WORD_W-1:0] unused_pair_word;

  nyk_ram_1r1w #(
      .WIDTH (QWORD_W * LIFT),
      .DEPTH (Q_DEPTH),
      .ADDR_W(QADDR_W)
  ) u_q_store (
      .clk      (clk),
      .rd_enable(wb1_valid_reg & wb1_write_reg),
      .rd_addr  (wb1_q_address_reg),
      .rd_data  (q_read_data),
      .wr_enable(q_write_valid),
      .wr_addr  (q_write_address),
      .wr_data  (q_write_data)
  );

  nyk_code_table #(
      .LIFT(LIFT)
  ) u_pair (
      .row           (wb1_row_reg),
      .pair          (wb1_pair_reg),
      .write_position({PAIR_W{1'b0}}),
      .column        ({COL_W{1'b0}}),
      .row_pairs     (unused_pair_pairs),
      .row_degree    (unused_pair_degree),
      .pair_used_a   (pair_used_a),
      .pair_used_b   (pair_used_b),
      .pair_column_a (pair_column_a),
      .pair_column_b (pair_column_b),
      .pair_word_a   (pair_word_a),
      .pair_word_b   (pair_word_b),
      .pair_shift_a  (pair_shift_a),
      .pair_shift_b  (pair_shift_b),
      .write_pair    (unused_pair_write_pair),
      .column_bank   (unused_pair_bank),
      .column_word   (unused_pair_word)
  );

  reg                wb2_valid_reg;
  reg                wb2_write_reg;
  reg                wb2_first_reg;
  reg                wb2_row_end_reg;
  reg                wb2_last_reg;
  reg                wb2_first_row_reg;
  reg  [   ID_W-1:0] wb2_buffer_reg;
  reg                wb2_used_a_reg;
  reg                wb2_used_b_reg;
  reg  [  COL_W-1:0] wb2_column_a_reg;
  reg  [  COL_W-1:0] wb2_column_b_reg;
  reg  [ WORD_W-1:0] wb2_word_a_reg;
  reg  [ WORD_W-1:0] wb2_word_b_reg;
  reg  [SHIFT_W-1:0] wb2_shift_a_reg;
  reg  [SHIFT_W-1:0] wb2_shift_b_reg;
  wire [       GROUPS-1:0] wb2_q_bypass;
  wire [GROUPS*PAIR_W-1:0] wb2_pair;

  wire               wb1_q_written = q_write_valid && q_write_address == wb1_q_address_reg;

  // The bypass select and the pair are held in one flop for each group of
  // eight lanes, because a single flop would drive every bit of the word.
  // The copies are kept so that synthesis does not join them again.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      (* keep *) reg              wb2_q_bypass_reg;
      (* keep *) reg [PAIR_W-1:0] wb2_pair_reg;

      always @(posedge clk) begin
        wb2_q_bypass_reg <= wb1_q_written;
        wb2_pair_reg     <= wb1_pair_reg;
      end

      assign wb2_q_bypass[group] = wb2_q_bypass_reg;
      assign wb2_pair[group*PAIR_W+:PAIR_W] = wb2_pair_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) wb2_valid_reg <= 1'b0;
    else wb2_valid_reg <= wb1_valid_reg;
    wb2_write_reg     <= wb1_write_reg;
    wb2_first_reg     <= wb1_first_reg;
    wb2_row_end_reg   <= wb1_row_end_reg;
    wb2_last_reg      <= wb1_last_reg;
    wb2_first_row_reg <= wb1_row_reg == {ROW_W{1'b0}};
    wb2_buffer_reg    <= wb1_buffer_reg;
    wb2_used_a_reg    <= pair_used_a;
    wb2_used_b_reg    <= pair_used_b;
    wb2_column_a_reg  <= pair_column_a;
    wb2_column_b_reg  <= pair_column_b;
    wb2_word_a_reg    <= pair_word_a;
    wb2_word_b_reg    <= pair_word_b;
    wb2_shift_a_reg   <= pair_shift_a;
    wb2_shift_b_reg   <= pair_shift_b;
  end

  // MESSAGE CHOICE
  // The message of the row in write-back, chosen with the row's first pair
  // and held for its other pairs. The choice is registered here because its
  // select fans out to every lane of the word.
  wire wb1_message_merging = merge_valid && merge_entry == wb1_entry_reg;
  wire wb1_message_arriving = result_valid && result_entry == wb1_entry_reg;
  reg [WBMSG_W*LIFT-1:0] message_reg;

  always @(posedge clk) begin
    if (wb1_valid_reg && wb1_first_reg) begin
      if (wb1_message_merging) message_reg <= merge_wb_message;
      else if (wb1_message_arriving) message_reg <= result_wb_message;
      else message_reg <= message_read_data;
    end
  end

  // WRITE-BACK STAGE 2: P = sat(Q + R_new)
  // Pairs of a frame that converged in an earlier iteration are dropped here.
  wire write_effective = wb2_valid_reg & wb2_write_reg & ~early_stopped[wb2_buffer_reg];

  reg [POST_W*LIFT-1:0] post_a_next;
  reg [POST_W*LIFT-1:0] post_b_next;
  reg [LIFT-1:0] hard_old_a;
  reg [LIFT-1:0] hard_old_b;

  always @(*) begin : p_write_back
    reg [QWORD_W-1:0] q_word;
    reg [WBMSG_W-1:0] message;
    reg [POST_W-1:0] q_a;
    reg [POST_W-1:0] q_b;
    reg [MAG_W-1:0] mag_a;
    reg [MAG_W-1:0] mag_b;
    reg negative_a;
    reg negative_b;
    reg [POST_W:0] wide_a;
    reg [POST_W:0] wide_b;
    reg [PAIR_W-1:0] pair;
    for (lane_index = 0; lane_index < LIFT; lane_index = lane_index + 1) begin
      q_word = wb2_q_bypass[lane_index/GROUP_LANES] ?
          q_previous_data[lane_index*QWORD_W+:QWORD_W] : q_read_data[lane_index*QWORD_W+:QWORD_W];
      pair = wb2_pair[(lane_index/GROUP_LANES)*PAIR_W+:PAIR_W];
      message = message_reg[lane_index*WBMSG_W+:WBMSG_W];
      q_a = q_word[Q_A_LSB+:POST_W];
      q_b = q_word[Q_B_LSB+:POST_W];
      hard_old_a[lane_index] = q_word[HARD_A_BIT];
      hard_old_b[lane_index] = q_word[HARD_B_BIT];
      mag_a = (message[INDEX_LSB+:EDGE_W] == {pair, 1'b0}) ? message[MIN2_LSB+:MAG_W] :
          message[MIN1_LSB+:MAG_W];
      mag_b = (message[INDEX_LSB+:EDGE_W] == {pair, 1'b1}) ? message[MIN2_LSB+:MAG_W] :
          message[MIN1_LSB+:MAG_W];
      negative_a = message[SIGN_BIT] ^ q_a[POST_W-1];
      negative_b = message[SIGN_BIT] ^ q_b[POST_W-1];
      wide_a = {q_a[POST_W-1], q_a};
      wide_b = {q_b[POST_W-1], q_b};
      post_a_next[lane_index*POST_W+:POST_W] = saturate(negative_a ? wide_a - {{(POST_W + 1 - MAG_W) {1'b0}}, mag_a} :
                       wide_a + {{(POST_W + 1 - MAG_W) {1'b0}}, mag_a});
      post_b_next[lane_index*POST_W+:POST_W] = saturate(negative_b ? wide_b - {{(POST_W + 1 - MAG_W) {1'b0}}, mag_b} :
                       wide_b + {{(POST_W + 1 - MAG_W) {1'b0}}, mag_b});
    end
  end

  assign commit_valid = write_effective;
  assign commit_buffer = wb2_buffer_reg;
  assign commit_used_a = wb2_used_a_reg;
  assign commit_used_b = wb2_used_b_reg;
  assign commit_column_a = wb2_column_a_reg;
  assign commit_column_b = wb2_column_b_reg;
  assign commit_shift_a = wb2_shift_a_reg;
  assign commit_shift_b = wb2_shift_b_reg;

  // The write control leaves from this stage and the data from the next. The
  // buffer registers the control on its own side, so that its write muxes are
  // steered from its own flops and the write still lands with the data.
  assign wr_valid = write_effective;
  assign wr_buffer = wb2_buffer_reg;
  assign wr_enable_a = write_effective & wb2_used_a_reg;
  assign wr_enable_b = write_effective & wb2_used_b_reg;
  assign wr_word_a = wb2_word_a_reg;
  assign wr_word_b = wb2_word_b_reg;

  reg            wb3_valid_reg;
  reg            wb3_write_reg;
  reg            wb3_first_reg;
  reg            wb3_row_end_reg;
  reg            wb3_last_reg;
  reg            wb3_first_row_reg;
  reg            wb3_used_a_reg;
  reg            wb3_used_b_reg;
  reg [LIFT-1:0] wb3_hard_old_a_reg;
  reg [LIFT-1:0] wb3_hard_old_b_reg;
  reg [ID_W-1:0] wb3_buffer_reg;

  always @(posedge clk) begin
    if (rst) wb3_valid_reg <= 1'b0;
    else wb3_valid_reg <= wb2_valid_reg;
    wb3_buffer_reg     <= wb2_buffer_reg;
    wr_post_a          <= post_a_next;
    wr_post_b          <= post_b_next;
    wb3_write_reg      <= write_effective;
    wb3_first_reg      <= wb2_first_reg;
    wb3_row_end_reg    <= wb2_row_end_reg;
    wb3_last_reg       <= wb2_last_reg;
    wb3_first_row_reg  <= wb2_first_row_reg;
    wb3_used_a_reg     <= wb2_used_a_reg;
    wb3_used_b_reg     <= wb2_used_b_reg;
    wb3_hard_old_a_reg <= hard_old_a;
    wb3_hard_old_b_reg <= hard_old_b;
  end

  // WRITE-BACK STAGE 3: ROW CHECK ON THE WRITTEN HARD DECISIONS
  reg [LIFT-1:0] hard_new_a;
  reg [LIFT-1:0] hard_new_b;
  reg [LIFT-1:0] zero_a;
  reg [LIFT-1:0] zero_b;
  reg [LIFT-1:0] parity_reg;
  reg            unsteady_reg;

  always @(*) begin
    for (check_index = 0; check_index < LIFT; check_index = check_index + 1) begin
      zero_a[check_index] = wr_post_a[check_index*POST_W+:POST_W] == {POST_W{1'b0}};
      zero_b[check_index] = wr_post_b[check_index*POST_W+:POST_W] == {POST_W{1'b0}};
      hard_new_a[check_index] = wr_post_a[check_index*POST_W+POST_W-1] | zero_a[check_index];
      hard_new_b[check_index] = wr_post_b[check_index*POST_W+POST_W-1] | zero_b[check_index];
    end
  end

  wire [LIFT-1:0] unsteady_a = (hard_new_a ^ wb3_hard_old_a_reg) | zero_a;
  wire [LIFT-1:0] unsteady_b = (hard_new_b ^ wb3_hard_old_b_reg) | zero_b;
  wire pair_unsteady = (wb3_used_a_reg & (|unsteady_a)) | (wb3_used_b_reg & (|unsteady_b));
  wire [LIFT-1:0] parity_next = (wb3_first_reg ? {LIFT{1'b0}} : parity_reg)
      ^ (hard_new_a & {LIFT{wb3_used_a_reg}}) ^ (hard_new_b & {LIFT{wb3_used_b_reg}});
  wire unsteady_next = (wb3_first_reg ? 1'b0 : unsteady_reg) | pair_unsteady;

  reg row_nonzero_reg;
  reg row_unsteady_reg;

  always @(posedge clk) begin
    if (wb3_valid_reg && wb3_write_reg) begin
      parity_reg   <= parity_next;
      unsteady_reg <= unsteady_next;
    end
  end

  always @(posedge clk) begin
    if (rst) row_end_valid <= 1'b0;
    else row_end_valid <= wb3_valid_reg & wb3_row_end_reg;
    row_end_buffer            <= wb3_buffer_reg;
    row_end_first_row         <= wb3_first_row_reg;
    row_end_last_of_iteration <= wb3_last_reg;
    row_end_squashed          <= !wb3_write_reg;
    row_nonzero_reg           <= |parity_next;
    row_unsteady_reg          <= unsteady_next;
  end

  assign row_end_ok = !row_nonzero_reg && !row_unsteady_reg;

endmodule
