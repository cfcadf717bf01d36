// Layered min-sum decoder with two write-back lanes and the final check.
`include "nyk_defs.vh"

module nyk_dec #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    input wire cfg_early_stop,

    // FRAMES
    input  wire [            `NYK_BUFFERS-1:0] decode_active,
    input  wire [            `NYK_BUFFERS-1:0] decode_start,
    input  wire [`NYK_BUFFERS*`NYK_RATE_W-1:0] decode_rate,
    input  wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot,
    input  wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_age,
    input  wire [            `NYK_BUFFERS-1:0] decode_deadline,
    output wire                                decode_done,
    output wire [           `NYK_BUF_ID_W-1:0] decode_done_buffer,
    output wire                                decode_done_stopped,

    // POSTERIOR PORTS
    output wire                                      dec_rd_valid,
    output wire [                 `NYK_BUF_ID_W-1:0] dec_rd_buffer,
    output wire [                   `NYK_WORD_W-1:0] dec_rd_word_a,
    output wire [                   `NYK_WORD_W-1:0] dec_rd_word_b,
    input  wire [              `NYK_POST_W*LIFT-1:0] dec_rd_post_a,
    input  wire [              `NYK_POST_W*LIFT-1:0] dec_rd_post_b,
    output wire [                 `NYK_WR_LANES-1:0] dec_wr_valid,
    output wire [   `NYK_WR_LANES*`NYK_BUF_ID_W-1:0] dec_wr_buffer,
    output wire [                 `NYK_WR_LANES-1:0] dec_wr_enable_a,
    output wire [                 `NYK_WR_LANES-1:0] dec_wr_enable_b,
    output wire [     `NYK_WR_LANES*`NYK_WORD_W-1:0] dec_wr_word_a,
    output wire [     `NYK_WR_LANES*`NYK_WORD_W-1:0] dec_wr_word_b,
    output wire [`NYK_WR_LANES*`NYK_POST_W*LIFT-1:0] dec_wr_post_a,
    output wire [`NYK_WR_LANES*`NYK_POST_W*LIFT-1:0] dec_wr_post_b,

    // CHECK
    input  wire                          check_start,
    input  wire [     `NYK_BUF_ID_W-1:0] check_buffer,
    input  wire [       `NYK_RATE_W-1:0] check_rate,
    output wire                          chk_rd_valid,
    output wire [       `NYK_WORD_W-1:0] chk_rd_word_a,
    output wire [       `NYK_WORD_W-1:0] chk_rd_word_b,
    input  wire [  `NYK_POST_W*LIFT-1:0] chk_rd_post_a,
    input  wire [  `NYK_POST_W*LIFT-1:0] chk_rd_post_b,
    input  wire [              LIFT-1:0] chk_rd_hard_a,
    input  wire [              LIFT-1:0] chk_rd_hard_b,
    output wire                          check_done,
    output wire [     `NYK_BUF_ID_W-1:0] check_done_buffer,
    output wire                          check_uncorrectable,
    output wire [       `NYK_ITER_W-1:0] check_iterations,
    output wire [`NYK_CHECK_COUNT_W-1:0] check_corrected,
    output wire [`NYK_CHECK_COUNT_W-1:0] check_bits,

    // ROTATION LOOKUP
    input  wire [`NYK_BUF_ID_W-1:0] rot_buffer,
    input  wire [   `NYK_COL_W-1:0] rot_column,
    output wire [ `NYK_SHIFT_W-1:0] rot_shift
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam LANES = `NYK_WR_LANES;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam SLOT_W = `NYK_SLOT_W;
  localparam ROW_W = `NYK_ROW_W;
  localparam PAIR_W = `NYK_PAIR_W;
  localparam COL_W = `NYK_COL_W;
  localparam WORD_W = `NYK_WORD_W;
  localparam SHIFT_W = `NYK_SHIFT_W;
  localparam ITER_W = `NYK_ITER_W;
  localparam POST_W = `NYK_POST_W * LIFT;
  localparam LIFT_W = (LIFT >= 256) ? 8 : (LIFT >= 128) ? 7 : (LIFT >= 64) ? 6 : 5;
  localparam ENTRY_W = 3;  // rows queued a lane
  localparam QADDR_W = 5;  // pairs held in a Q store
  localparam MSG_W = 2 * `NYK_MAG_W + `NYK_EDGE_W + 2 * `NYK_MAX_PAIRS;
  localparam WBMSG_W = 2 * `NYK_MAG_W + `NYK_EDGE_W + 1;
  localparam QWORD_W = 2 * (`NYK_POST_W + 1);

  // ISSUE
  wire [          BUFFERS-1:0] may_issue;
  wire [          BUFFERS-1:0] frame_busy;
  wire [          BUFFERS-1:0] frame_lane;
  wire [          BUFFERS-1:0] issue_finished;
  wire [          BUFFERS-1:0] early_stopped;
  wire [          BUFFERS-1:0] early_stop_enable;
  wire [   BUFFERS*ITER_W-1:0] iterations;
  wire [    LANES*ENTRY_W-1:0] lane_tail_entry;
  wire [    LANES*QADDR_W-1:0] lane_q_tail;
  wire [LANES*(QADDR_W+1)-1:0] lane_q_free;
  wire [            LANES-1:0] lane_rows_full;
  wire [            LANES-1:0] commit_valid;
  wire [       LANES*ID_W-1:0] commit_buffer;
  wire [            LANES-1:0] commit_used_a;
  wire [            LANES-1:0] commit_used_b;
  wire [      LANES*COL_W-1:0] commit_column_a;
  wire [      LANES*COL_W-1:0] commit_column_b;
  wire [    LANES*SHIFT_W-1:0] commit_shift_a;
  wire [    LANES*SHIFT_W-1:0] commit_shift_b;
  wire [           SLOT_W-1:0] issue_slot;
  wire [            ROW_W-1:0] issue_row;
  wire [           PAIR_W-1:0] issue_pair;
  wire                         issue_first;
  wire                         issue_last;
  wire                         issue_lane;
  wire [          ENTRY_W-1:0] issue_entry;
  wire [          QADDR_W-1:0] issue_q_address;
  wire                         issue_used_a;
  wire                         issue_used_b;
  wire [          SHIFT_W-1:0] issue_shift_a;
  wire [          SHIFT_W-1:0] issue_shift_b;
  wire [            COL_W-1:0] issue_column_a;
  wire [            COL_W-1:0] issue_column_b;
  wire [          SHIFT_W-1:0] issue_rotation_a;
  wire [          SHIFT_W-1:0] issue_rotation_b;
  wire [            LANES-1:0] alloc_valid;
  wire [             ID_W-1:0] alloc_buffer;
  wire [            ROW_W-1:0] alloc_row;
  wire [           PAIR_W-1:0] alloc_pairs;
  wire                         alloc_last_of_iteration;
  wire [            LANES-1:0] abort_valid;
  wire [          ENTRY_W-1:0] abort_entry;

  nyk_dec_issue #(
      .LIFT   (LIFT),
      .ENTRY_W(ENTRY_W),
      .QADDR_W(QADDR_W)
  ) u_issue (
      .clk                    (clk),
      .rst                    (rst),
      .decode_active          (decode_active),
      .decode_start           (decode_start),
      .decode_rate            (decode_rate),
      .decode_slot            (decode_slot),
      .decode_age             (decode_age),
      .may_issue              (may_issue),
      .frame_busy             (frame_busy),
      .frame_lane             (frame_lane),
      .issue_finished         (issue_finished),
      .lane_tail_entry        (lane_tail_entry),
      .lane_q_tail            (lane_q_tail),
      .lane_q_free            (lane_q_free),
      .lane_rows_full         (lane_rows_full),
      .commit_valid           (commit_valid),
      .commit_buffer          (commit_buffer),
      .commit_used_a          (commit_used_a),
      .commit_used_b          (commit_used_b),
      .commit_column_a        (commit_column_a),
      .commit_column_b        (commit_column_b),
      .dec_rd_valid           (dec_rd_valid),
      .dec_rd_buffer          (dec_rd_buffer),
      .dec_rd_word_a          (dec_rd_word_a),
      .dec_rd_word_b          (dec_rd_word_b),
      .issue_slot             (issue_slot),
      .issue_row              (issue_row),
      .issue_pair             (issue_pair),
      .issue_first            (issue_first),
      .issue_last             (issue_last),
      .issue_lane             (issue_lane),
      .issue_entry            (issue_entry),
      .issue_q_address        (issue_q_address),
      .issue_used_a           (issue_used_a),
      .issue_used_b           (issue_used_b),
      .issue_shift_a          (issue_shift_a),
      .issue_shift_b          (issue_shift_b),
      .issue_column_a         (issue_column_a),
      .issue_column_b         (issue_column_b),
      .alloc_valid            (alloc_valid),
      .alloc_buffer           (alloc_buffer),
      .alloc_row              (alloc_row),
      .alloc_pairs            (alloc_pairs),
      .alloc_last_of_iteration(alloc_last_of_iteration),
      .abort_valid            (abort_valid),
      .abort_entry            (abort_entry)
  );

  // ROTATION TABLE
  wire [ID_W-1:0] check_lookup_buffer;
  wire [COL_W-1:0] check_lookup_column_a;
  wire [COL_W-1:0] check_lookup_column_b;
  wire [SHIFT_W-1:0] check_rotation_a;
  wire [SHIFT_W-1:0] check_rotation_b;

  nyk_dec_rotation u_rotation (
      .clk                  (clk),
      .rst                  (rst),
      .decode_start         (decode_start),
      .commit_valid         (commit_valid),
      .commit_buffer        (commit_buffer),
      .commit_used_a        (commit_used_a),
      .commit_used_b        (commit_used_b),
      .commit_column_a      (commit_column_a),
      .commit_column_b      (commit_column_b),
      .commit_shift_a       (commit_shift_a),
      .commit_shift_b       (commit_shift_b),
      .issue_buffer         (dec_rd_buffer),
      .issue_column_a       (issue_column_a),
      .issue_column_b       (issue_column_b),
      .issue_rotation_a     (issue_rotation_a),
      .issue_rotation_b     (issue_rotation_b),
      .check_lookup_buffer  (check_lookup_buffer),
      .check_lookup_column_a(check_lookup_column_a),
      .check_lookup_column_b(check_lookup_column_b),
      .check_rotation_a     (check_rotation_a),
      .check_rotation_b     (check_rotation_b),
      .rot_buffer           (rot_buffer),
      .rot_column           (rot_column),
      .rot_shift            (rot_shift)
  );

  // DATAPATH
  wire                    q_write_valid;
  wire                    q_write_lane;
  wire [     QADDR_W-1:0] q_write_address;
  wire [QWORD_W*LIFT-1:0] q_write_data;
  wire [QWORD_W*LIFT-1:0] q_previous_data;
  wire                    ready_valid;
  wire                    ready_lane;
  wire [     ENTRY_W-1:0] ready_entry;
  wire                    merge_valid;
  wire                    merge_lane;
  wire [     ENTRY_W-1:0] merge_entry;
  wire [WBMSG_W*LIFT-1:0] merge_wb_message;
  wire                    result_valid;
  wire                    result_lane;
  wire [     ENTRY_W-1:0] result_entry;
  wire [WBMSG_W*LIFT-1:0] result_wb_message;

  nyk_dec_datapath #(
      .LIFT   (LIFT),
      .LIFT_W (LIFT_W),
      .ENTRY_W(ENTRY_W),
      .QADDR_W(QADDR_W),
      .MSG_W  (MSG_W),
      .WBMSG_W(WBMSG_W),
      .QWORD_W(QWORD_W)
  ) u_datapath (
      .clk              (clk),
      .rst              (rst),
      .decode_start     (decode_start),
      .issue_valid      (dec_rd_valid),
      .issue_buffer     (dec_rd_buffer),
      .issue_slot       (issue_slot),
      .issue_row        (issue_row),
      .issue_pair       (issue_pair),
      .issue_first      (issue_first),
      .issue_last       (issue_last),
      .issue_lane       (issue_lane),
      .issue_entry      (issue_entry),
      .issue_q_address  (issue_q_address),
      .issue_used_a     (issue_used_a),
      .issue_used_b     (issue_used_b),
      .issue_shift_a    (issue_shift_a),
      .issue_shift_b    (issue_shift_b),
      .issue_rotation_a (issue_rotation_a),
      .issue_rotation_b (issue_rotation_b),
      .dec_rd_post_a    (dec_rd_post_a),
      .dec_rd_post_b    (dec_rd_post_b),
      .q_write_valid    (q_write_valid),
      .q_write_lane     (q_write_lane),
      .q_write_address  (q_write_address),
      .q_write_data     (q_write_data),
      .q_previous_data  (q_previous_data),
      .ready_valid      (ready_valid),
      .ready_lane       (ready_lane),
      .ready_entry      (ready_entry),
      .merge_valid      (merge_valid),
      .merge_lane       (merge_lane),
      .merge_entry      (merge_entry),
      .merge_wb_message (merge_wb_message),
      .result_valid     (result_valid),
      .result_lane      (result_lane),
      .result_entry     (result_entry),
      .result_wb_message(result_wb_message)
  );

  // WRITE-BACK LANES
  wire [LANES-1:0] row_end_valid;
  wire [LANES*ID_W-1:0] row_end_buffer;
  wire [LANES-1:0] row_end_first_row;
  wire [LANES-1:0] row_end_last_of_iteration;
  wire [LANES-1:0] row_end_squashed;
  wire [LANES-1:0] row_end_ok;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire this_lane = l[0];

      nyk_dec_lane #(
          .LIFT   (LIFT),
          .ENTRY_W(ENTRY_W),
          .QADDR_W(QADDR_W),
          .WBMSG_W(WBMSG_W),
          .QWORD_W(QWORD_W)
      ) u_lane (
          .clk                      (clk),
          .rst                      (rst),
          .early_stopped            (early_stopped),
          .early_stop_enable        (early_stop_enable),
          .alloc_valid              (alloc_valid[l]),
          .alloc_buffer             (alloc_buffer),
          .alloc_row                (alloc_row),
          .alloc_pairs              (alloc_pairs),
          .alloc_last_of_iteration  (alloc_last_of_iteration),
          .abort_valid              (abort_valid[l]),
          .abort_entry              (abort_entry),
          .ready_valid              (ready_valid && ready_lane == this_lane),
          .ready_entry              (ready_entry),
          .merge_valid              (merge_valid && merge_lane == this_lane),
          .merge_entry              (merge_entry),
          .merge_wb_message         (merge_wb_message),
          .tail_entry               (lane_tail_entry[l*ENTRY_W+:ENTRY_W]),
          .q_tail_address           (lane_q_tail[l*QADDR_W+:QADDR_W]),
          .q_free                   (lane_q_free[l*(QADDR_W+1)+:QADDR_W+1]),
          .rows_full                (lane_rows_full[l]),
          .q_write_valid            (q_write_valid && q_write_lane == this_lane),
          .q_write_address          (q_write_address),
          .q_write_data             (q_write_data),
          .q_previous_data          (q_previous_data),
          .result_valid             (result_valid && result_lane == this_lane),
          .result_entry             (result_entry),
          .result_wb_message        (result_wb_message),
          .wr_valid                 (dec_wr_valid[l]),
          .wr_buffer                (dec_wr_buffer[l*ID_W+:ID_W]),
          .wr_enable_a              (dec_wr_enable_a[l]),
          .wr_enable_b              (dec_wr_enable_b[l]),
          .wr_word_a                (dec_wr_word_a[l*WORD_W+:WORD_W]),
          .wr_word_b                (dec_wr_word_b[l*WORD_W+:WORD_W]),
          .wr_post_a                (dec_wr_post_a[l*POST_W+:POST_W]),
          .wr_post_b                (dec_wr_post_b[l*POST_W+:POST_W]),
          .commit_valid             (commit_valid[l]),
          .commit_buffer            (commit_buffer[l*ID_W+:ID_W]),
          .commit_used_a            (commit_used_a[l]),
          .commit_used_b            (commit_used_b[l]),
          .commit_column_a          (commit_column_a[l*COL_W+:COL_W]),
          .commit_column_b          (commit_column_b[l*COL_W+:COL_W]),
          .commit_shift_a           (commit_shift_a[l*SHIFT_W+:SHIFT_W]),
          .commit_shift_b           (commit_shift_b[l*SHIFT_W+:SHIFT_W]),
          .row_end_valid            (row_end_valid[l]),
          .row_end_buffer           (row_end_buffer[l*ID_W+:ID_W]),
          .row_end_first_row        (row_end_first_row[l]),
          .row_end_last_of_iteration(row_end_last_of_iteration[l]),
          .row_end_squashed         (row_end_squashed[l]),
          .row_end_ok               (row_end_ok[l])
      );
    end
  endgenerate

  // FRAME STATE
  nyk_dec_frame u_frame (
      .clk                      (clk),
      .rst                      (rst),
      .cfg_early_stop           (cfg_early_stop),
      .decode_start             (decode_start),
      .decode_deadline          (decode_deadline),
      .issue_finished           (issue_finished),
      .alloc_valid              (alloc_valid),
      .alloc_buffer             (alloc_buffer),
      .row_end_valid            (row_end_valid),
      .row_end_buffer           (row_end_buffer),
      .row_end_first_row        (row_end_first_row),
      .row_end_last_of_iteration(row_end_last_of_iteration),
      .row_end_squashed         (row_end_squashed),
      .row_end_ok               (row_end_ok),
      .may_issue                (may_issue),
      .frame_busy               (frame_busy),
      .frame_lane               (frame_lane),
      .early_stopped            (early_stopped),
      .early_stop_enable        (early_stop_enable),
      .iterations               (iterations),
      .decode_done              (decode_done),
      .decode_done_buffer       (decode_done_buffer),
      .decode_done_stopped      (decode_done_stopped)
  );

  // FINAL CHECK
  nyk_dec_check #(
      .LIFT  (LIFT),
      .LIFT_W(LIFT_W)
  ) u_check (
      .clk                (clk),
      .rst                (rst),
      .check_start        (check_start),
      .check_buffer       (check_buffer),
      .check_rate         (check_rate),
      .chk_rd_valid       (chk_rd_valid),
      .chk_rd_word_a      (chk_rd_word_a),
      .chk_rd_word_b      (chk_rd_word_b),
      .chk_rd_post_a      (chk_rd_post_a),
      .chk_rd_post_b      (chk_rd_post_b),
      .chk_rd_hard_a      (chk_rd_hard_a),
      .chk_rd_hard_b      (chk_rd_hard_b),
      .lookup_buffer      (check_lookup_buffer),
      .lookup_column_a    (check_lookup_column_a),
      .lookup_column_b    (check_lookup_column_b),
      .rotation_a         (check_rotation_a),
      .rotation_b         (check_rotation_b),
      .iterations         (iterations),
      .check_done         (check_done),
      .check_done_buffer  (check_done_buffer),
      .check_uncorrectable(check_uncorrectable),
      .check_iterations   (check_iterations),
      .check_corrected    (check_corrected),
      .check_bits         (check_bits)
  );

endmodule
