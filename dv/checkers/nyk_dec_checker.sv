// Assertions on the decoder's buffer ports and frame handshakes.
`include "nyk_defs.vh"

module nyk_dec_checker (
    input logic clk,
    input logic rst,

    input logic [            `NYK_BUFFERS-1:0] decode_active,
    input logic [            `NYK_BUFFERS-1:0] decode_start,
    input logic [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot,
    input logic [            `NYK_BUFFERS-1:0] decode_deadline,
    input logic                                decode_done,
    input logic [           `NYK_BUF_ID_W-1:0] decode_done_buffer,

    input logic                     dec_rd_valid,
    input logic [`NYK_BUF_ID_W-1:0] dec_rd_buffer,
    input logic [  `NYK_WORD_W-1:0] dec_rd_word_a,
    input logic [  `NYK_WORD_W-1:0] dec_rd_word_b,
    input logic                     issue_used_a,
    input logic                     issue_used_b,

    input logic [                1:0] dec_wr_valid,
    input logic [2*`NYK_BUF_ID_W-1:0] dec_wr_buffer,
    input logic [                1:0] dec_wr_enable_a,
    input logic [                1:0] dec_wr_enable_b,
    input logic [  2*`NYK_WORD_W-1:0] dec_wr_word_a,
    input logic [  2*`NYK_WORD_W-1:0] dec_wr_word_b,

    input logic                     check_start,
    input logic [`NYK_BUF_ID_W-1:0] check_buffer,
    input logic                     check_done,
    input logic [`NYK_BUF_ID_W-1:0] check_done_buffer,

    input logic [                1:0] alloc_valid,
    input logic [`NYK_BUF_ID_W-1:0]   alloc_buffer,
    input logic [                1:0] row_end_valid,
    input logic [2*`NYK_BUF_ID_W-1:0] row_end_buffer
);

  localparam int BUFFERS = `NYK_BUFFERS;
  localparam int ID_W = `NYK_BUF_ID_W;
  localparam int SLOT_W = `NYK_SLOT_W;
  localparam int WORD_W = `NYK_WORD_W;
  localparam int WORDS = `NYK_BANK_WORDS;
  localparam int DEADLINE_CYCLES = `NYK_DEADLINE_LEAD - `NYK_CHECK_LEAD - 1;  // move to CHECK decided at R - 171
  localparam int CHECK_CYCLES = `NYK_CHECK_CYCLES_MAX;

  // OUTSTANDING WRITES
  // A word read for a row owes a write-back until that write lands. Rows that
  // are squashed never write, so the debt of a frame is dropped when it ends.
  // The write control comes one cycle ahead of the data, and a write lands
  // with its data.
  logic [BUFFERS*WORDS-1:0] owed_a;
  logic [BUFFERS*WORDS-1:0] owed_b;
  logic [      BUFFERS-1:0] decoding;
  logic [              1:0] land_a;
  logic [              1:0] land_b;
  logic [       2*ID_W-1:0] land_buffer;
  logic [     2*WORD_W-1:0] land_word_a;
  logic [     2*WORD_W-1:0] land_word_b;

  always_ff @(posedge clk) begin
    land_a      <= rst ? 2'b00 : dec_wr_valid & dec_wr_enable_a;
    land_b      <= rst ? 2'b00 : dec_wr_valid & dec_wr_enable_b;
    land_buffer <= dec_wr_buffer;
    land_word_a <= dec_wr_word_a;
    land_word_b <= dec_wr_word_b;
  end

  function automatic int word_index(input logic [ID_W-1:0] buffer, input logic [WORD_W-1:0] word);
    return int'(buffer) * WORDS + int'(word);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_a   <= '0;
      owed_b   <= '0;
      decoding <= '0;
    end else begin
      if (dec_rd_valid && issue_used_a) owed_a[word_index(dec_rd_buffer, dec_rd_word_a)] <= 1'b1;
      if (dec_rd_valid && issue_used_b) owed_b[word_index(dec_rd_buffer, dec_rd_word_b)] <= 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (land_a[lane])
          owed_a[word_index(
              land_buffer[lane*ID_W+:ID_W], land_word_a[lane*WORD_W+:WORD_W]
          )] <= 1'b0;
        if (land_b[lane])
          owed_b[word_index(
              land_buffer[lane*ID_W+:ID_W], land_word_b[lane*WORD_W+:WORD_W]
          )] <= 1'b0;
      end
      for (int b = 0; b < BUFFERS; b++) begin
        if (decode_start[b] || (decode_done && decode_done_buffer == b[ID_W-1:0])) begin
          owed_a[b*WORDS+:WORDS] <= '0;
          owed_b[b*WORDS+:WORDS] <= '0;
        end
        if (decode_start[b]) decoding[b] <= 1'b1;
        else if (decode_done && decode_done_buffer == b[ID_W-1:0]) decoding[b] <= 1'b0;
      end
    end
  end

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.

  // SCOREBOARD
  read_after_write_a :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      dec_rd_valid && issue_used_a |-> !owed_a[word_index(
      dec_rd_buffer, dec_rd_word_a
  )]);

  read_after_write_b :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      dec_rd_valid && issue_used_b |-> !owed_b[word_index(
      dec_rd_buffer, dec_rd_word_b
  )]);

  // OWNERSHIP
  lanes_apart :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      &dec_wr_valid |-> dec_wr_buffer[0+:ID_W] != dec_wr_buffer[ID_W+:ID_W]);

  write_lane0_in_decode :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      dec_wr_valid[0] |-> decode_active[dec_wr_buffer[0+:ID_W]] && decoding[dec_wr_buffer[0+:ID_W]]);

  write_lane1_in_decode :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      dec_wr_valid[1] |-> decode_active[dec_wr_buffer[ID_W+:ID_W]] && decoding[dec_wr_buffer[ID_W+:ID_W]]);

  // A write lands the cycle after its control, so control given with the
  // frame's decode_done would land after it.
  write_lane0_before_done :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      decode_done && dec_wr_valid[0] && (dec_wr_enable_a[0] || dec_wr_enable_b[0])
      |-> dec_wr_buffer[0+:ID_W] != decode_done_buffer);

  write_lane1_before_done :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      decode_done && dec_wr_valid[1] && (dec_wr_enable_a[1] || dec_wr_enable_b[1])
      |-> dec_wr_buffer[ID_W+:ID_W] != decode_done_buffer);

  read_in_decode :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      dec_rd_valid |-> decode_active[dec_rd_buffer] && decoding[dec_rd_buffer]);

  // ONE LANE A FRAME
  // Rows of a frame are queued on one lane until all of them have ended.
  int rows_on[2][BUFFERS];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (rst) rows_on[lane][b] <= 0;
        else
          rows_on[lane][b] <= rows_on[lane][b] +
              int'(alloc_valid[lane] && alloc_buffer == b[ID_W-1:0]) -
              int'(row_end_valid[lane] && row_end_buffer[lane*ID_W+:ID_W] == b[ID_W-1:0]);
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    one_lane_a_frame :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        alloc_valid[lane] |-> rows_on[1-lane][alloc_buffer] == 0)
    else $error("row of buffer %0d queued on lane %0d while the other lane holds its rows",
                alloc_buffer, lane);
  end

  // DECODE SLOTS
  // The message store is indexed by slot, so two frames in DECODE must never
  // share one.
  for (genvar b = 0; b < BUFFERS; b++) begin : g_slot
    for (genvar c = b + 1; c < BUFFERS; c++) begin : g_other
      slots_apart :
      assert property (@(posedge clk) disable iff ($sampled(rst))
          decode_active[b] && decode_active[c] |->
          decode_slot[b*SLOT_W+:SLOT_W] != decode_slot[c*SLOT_W+:SLOT_W]);
    end
  end

  // FRAME HANDSHAKES
  done_once :
  assert property (@(posedge clk) disable iff ($sampled(rst)) decode_done |-> decoding[decode_done_buffer]);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_start
    start_when_idle :
    assert property (@(posedge clk) disable iff ($sampled(rst)) decode_start[b] |-> !decoding[b]);
  end

  // Every write lands and decode_done follows within the 30 cycles between the
  // deadline and the check slot.
  logic [BUFFERS-1:0] past_deadline;
  int                 deadline_age  [BUFFERS];

  always_ff @(posedge clk) begin
    if (rst) begin
      past_deadline <= '0;
      for (int b = 0; b < BUFFERS; b++) deadline_age[b] <= 0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (decode_start[b] || !decoding[b]) begin
          past_deadline[b] <= 1'b0;
          deadline_age[b]  <= 0;
        end else if (decode_deadline[b]) begin
          past_deadline[b] <= 1'b1;
          deadline_age[b]  <= 1;
        end else if (past_deadline[b]) begin
          deadline_age[b] <= deadline_age[b] + 1;
        end
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_deadline
    done_by_check_slot :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        past_deadline[b] && decoding[b] |-> deadline_age[b] <= DEADLINE_CYCLES);
  end

  // FINAL CHECK
  // A check_start in a reset cycle is dropped with its frame, so no check_done
  // may follow it.
  logic [ID_W-1:0] checking_buffer;
  logic            checking;

  always_ff @(posedge clk) begin
    if (rst) begin
      checking <= 1'b0;
    end else if (check_start) begin
      checking        <= 1'b1;
      checking_buffer <= check_buffer;
    end else if (check_done) begin
      checking <= 1'b0;
    end
  end

  check_in_time :
  assert property (@(posedge clk) disable iff ($sampled(rst)) check_start |-> ##[1:CHECK_CYCLES] check_done);

  check_done_after_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) check_done |-> checking);

  check_done_matches :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      check_done |-> check_done_buffer == checking_buffer);

endmodule

bind nyk_dec nyk_dec_checker u_checker (
    .clk               (clk),
    .rst               (rst),
    .decode_active     (decode_active),
    .decode_start      (decode_start),
    .decode_slot       (decode_slot),
    .decode_deadline   (decode_deadline),
    .decode_done       (decode_done),
    .decode_done_buffer(decode_done_buffer),
    .dec_rd_valid      (dec_rd_valid),
    .dec_rd_buffer     (dec_rd_buffer),
    .dec_rd_word_a     (dec_rd_word_a),
    .dec_rd_word_b     (dec_rd_word_b),
    .issue_used_a      (issue_used_a),
    .issue_used_b      (issue_used_b),
    .dec_wr_valid      (dec_wr_valid),
    .dec_wr_buffer     (dec_wr_buffer),
    .dec_wr_enable_a   (dec_wr_enable_a),
    .dec_wr_enable_b   (dec_wr_enable_b),
    .dec_wr_word_a     (dec_wr_word_a),
    .dec_wr_word_b     (dec_wr_word_b),
    .check_start       (check_start),
    .check_buffer      (check_buffer),
    .check_done        (check_done),
    .check_done_buffer (check_done_buffer),
    .alloc_valid       (alloc_valid),
    .alloc_buffer      (alloc_buffer),
    .row_end_valid     (row_end_valid),
    .row_end_buffer    (row_end_buffer)
);
