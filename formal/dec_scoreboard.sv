// Scoreboard and lane choice of the decoder's issue stage, with free lanes.
`include "nyk_defs.vh"

module nyk_dec_formal #(
    parameter LIFT = 32
) (
    input wire                               clk,
    input wire                               rst,
    input wire                               cfg_early_stop,
    input wire [           `NYK_BUFFERS-1:0] decode_active,
    input wire [           `NYK_BUFFERS-1:0] decode_start,
    input wire [`NYK_BUFFERS*`NYK_RATE_W-1:0] decode_rate,
    input wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot,
    input wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_age,
    input wire [           `NYK_BUFFERS-1:0] decode_deadline,
    input wire [                        5:0] lane_tail_entry,
    input wire [                        9:0] lane_q_tail,
    input wire [                       11:0] lane_q_free,
    input wire [                        1:0] lane_rows_full,
    input wire [                        1:0] commit_valid,
    input wire [        2*`NYK_BUF_ID_W-1:0] commit_buffer,
    input wire [                        1:0] commit_used_a,
    input wire [                        1:0] commit_used_b,
    input wire [           2*`NYK_COL_W-1:0] commit_column_a,
    input wire [           2*`NYK_COL_W-1:0] commit_column_b,
    input wire [                        1:0] row_end_valid,
    input wire [        2*`NYK_BUF_ID_W-1:0] row_end_buffer,
    input wire [                        1:0] row_end_first_row,
    input wire [                        1:0] row_end_last_of_iteration,
    input wire [                        1:0] row_end_squashed,
    input wire [                        1:0] row_end_ok
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam COL_W = `NYK_COL_W;
  localparam COLS = `NYK_BASE_COLS;
  localparam ROWS_A_LANE = 12;  // eight queued and four in write-back
  localparam COUNT_W = 5;

  wire [BUFFERS-1:0] may_issue;
  wire [BUFFERS-1:0] frame_busy;
  wire [BUFFERS-1:0] frame_lane;
  wire [BUFFERS-1:0] issue_finished;
  wire               dec_rd_valid;
  wire [   ID_W-1:0] dec_rd_buffer;
  wire               issue_used_a;
  wire               issue_used_b;
  wire [  COL_W-1:0] issue_column_a;
  wire [  COL_W-1:0] issue_column_b;
  wire [        1:0] alloc_valid;
  wire [   ID_W-1:0] alloc_buffer;
  wire               decode_done;
  wire [   ID_W-1:0] decode_done_buffer;

  nyk_dec_issue #(
      .LIFT   (LIFT),
      .ENTRY_W(3),
      .QADDR_W(5)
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
      .dec_rd_word_a          (),
      .dec_rd_word_b          (),
      .issue_slot             (),
      .issue_row              (),
      .issue_pair             (),
      .issue_first            (),
      .issue_last             (),
      .issue_lane             (),
      .issue_entry            (),
      .issue_q_address        (),
      .issue_used_a           (issue_used_a),
      .issue_used_b           (issue_used_b),
      .issue_shift_a          (),
      .issue_shift_b          (),
      .issue_column_a         (issue_column_a),
      .issue_column_b         (issue_column_b),
      .alloc_valid            (alloc_valid),
      .alloc_buffer           (alloc_buffer),
      .alloc_row              (),
      .alloc_pairs            (),
      .alloc_last_of_iteration(),
      .abort_valid            (),
      .abort_entry            ()
  );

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
      .early_stopped            (),
      .early_stop_enable        (),
      .iterations               (),
      .decode_done              (decode_done),
      .decode_done_buffer       (decode_done_buffer),
      .decode_done_stopped      ()
  );

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  integer b;
  integer c;
  integer l;

  // ROWS HELD BY EACH LANE
  // A lane ends only rows it was given, and holds at most twelve.
  reg [COUNT_W-1:0] rows_on[0:1][0:BUFFERS-1];
  reg [        7:0] lane_total[0:1];

  always @(*) begin
    for (l = 0; l < 2; l = l + 1) begin
      lane_total[l] = 8'd0;
      for (b = 0; b < BUFFERS; b = b + 1) lane_total[l] = lane_total[l] + {3'b000, rows_on[l][b]};
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < 2; l = l + 1) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (rst) rows_on[l][b] <= {COUNT_W{1'b0}};
        else
          rows_on[l][b] <= rows_on[l][b] +
              (alloc_valid[l] && alloc_buffer == b[ID_W-1:0]) -
              (row_end_valid[l] && row_end_buffer[l*ID_W+:ID_W] == b[ID_W-1:0]);
      end
    end
  end

  always @(*) begin
    if (!rst) begin
      for (l = 0; l < 2; l = l + 1) begin
        assume (lane_rows_full[l] || lane_total[l] < ROWS_A_LANE);
        for (b = 0; b < BUFFERS; b = b + 1) begin
          if (row_end_valid[l] && row_end_buffer[l*ID_W+:ID_W] == b[ID_W-1:0])
            assume (rows_on[l][b] != {COUNT_W{1'b0}});
        end
      end
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (decode_start[b]) assume (rows_on[0][b] == 0 && rows_on[1][b] == 0);
      end
      for (l = 0; l < 2; l = l + 1) begin
        if (commit_valid[l] && commit_used_a[l]) assume (commit_column_a[l*COL_W+:COL_W] < COLS);
        if (commit_valid[l] && commit_used_b[l]) assume (commit_column_b[l*COL_W+:COL_W] < COLS);
      end
    end
  end

  // DECODE WINDOW OF EACH BUFFER
  // A buffer enters DECODE with decode_start and leaves it the cycle after
  // its decode_done.
  reg [BUFFERS-1:0] active_last;
  reg               done_last;
  reg [   ID_W-1:0] done_buffer_last;

  always @(posedge clk) begin
    active_last      <= rst ? {BUFFERS{1'b0}} : decode_active;
    done_last        <= !rst && decode_done;
    done_buffer_last <= decode_done_buffer;
  end

  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        assume (decode_start[b] == (decode_active[b] && !active_last[b]));
        if (active_last[b] && !decode_active[b])
          assume (done_last && done_buffer_last == b[ID_W-1:0]);
      end
    end
  end

  // PENDING WRITES
  // A column read by an issued pair is pending from the issue until the
  // commit of its write-back. A new decode clears the buffer.
  reg  [COLS-1:0] pending[0:BUFFERS-1];
  wire            issue = u_issue.go;
  wire [ID_W-1:0] issue_buffer = u_issue.select;

  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      for (c = 0; c < COLS; c = c + 1) begin
        if (rst) begin
          pending[b][c] <= 1'b0;
        end else begin
          for (l = 0; l < 2; l = l + 1) begin
            if (commit_valid[l] && commit_buffer[l*ID_W+:ID_W] == b[ID_W-1:0] &&
                ((commit_used_a[l] && commit_column_a[l*COL_W+:COL_W] == c[COL_W-1:0]) ||
                 (commit_used_b[l] && commit_column_b[l*COL_W+:COL_W] == c[COL_W-1:0])))
              pending[b][c] <= 1'b0;
          end
          if (issue && issue_buffer == b[ID_W-1:0] &&
              ((u_issue.cand_used_a_reg[b] && u_issue.sel_column_a == c[COL_W-1:0]) ||
               (u_issue.cand_used_b_reg[b] && u_issue.sel_column_b == c[COL_W-1:0])))
            pending[b][c] <= 1'b1;
          if (decode_start[b]) pending[b][c] <= 1'b0;
        end
      end
    end
  end

  // DEADLINE
  // A frame past its deadline issues no further pair.
  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (u_frame.deadline_reg[b] || decode_deadline[b]) assert (!(issue && issue_buffer == b));
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!rst) begin
      // no pair issues while one of its columns has a write pending
      for (b = 0; b < BUFFERS; b = b + 1) begin
        for (c = 0; c < COLS; c = c + 1) begin
          if (issue && issue_buffer == b[ID_W-1:0] && u_issue.cand_used_a_reg[b] &&
              u_issue.sel_column_a == c[COL_W-1:0])
            assert (!pending[b][c]);
          if (issue && issue_buffer == b[ID_W-1:0] && u_issue.cand_used_b_reg[b] &&
              u_issue.sel_column_b == c[COL_W-1:0])
            assert (!pending[b][c]);
        end
      end

      // one lane serves a frame at a time
      for (l = 0; l < 2; l = l + 1) begin
        if (alloc_valid[l]) assert (rows_on[1-l][alloc_buffer] == {COUNT_W{1'b0}});
      end
      assert (alloc_valid != 2'b11);

      // INDUCTION STRENGTHENING
      for (b = 0; b < BUFFERS; b = b + 1) begin
        for (c = 0; c < COLS; c = c + 1) assert (pending[b][c] == u_issue.pending_reg[b*COLS+c]);
        assert (rows_on[0][b] == 0 || rows_on[1][b] == 0);
        if (u_frame.started_reg[b] && u_issue.cand_used_a_reg[b])
          assert (u_issue.cand_column_a_reg[b*COL_W+:COL_W] < COLS);
        if (u_frame.started_reg[b] && u_issue.cand_used_b_reg[b])
          assert (u_issue.cand_column_b_reg[b*COL_W+:COL_W] < COLS);
        assert (u_frame.outstanding_reg[b*COUNT_W+:COUNT_W] == rows_on[0][b] + rows_on[1][b]);
        if (rows_on[0][b] != 0) assert (!u_frame.lane_reg[b]);
        if (rows_on[1][b] != 0) assert (u_frame.lane_reg[b]);
      end
      for (l = 0; l < 2; l = l + 1) assert (lane_total[l] <= ROWS_A_LANE);
    end
  end

endmodule
