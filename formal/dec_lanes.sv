// Write lanes, row ends and completion of the whole decoder, with free frames.
`include "nyk_defs.vh"

module nyk_dec_lanes_formal #(
    parameter LIFT = 32
) (
    input wire                                clk,
    input wire                                rst,
    input wire                                cfg_early_stop,
    input wire [            `NYK_BUFFERS-1:0] decode_active,
    input wire [            `NYK_BUFFERS-1:0] decode_start,
    input wire [`NYK_BUFFERS*`NYK_RATE_W-1:0] decode_rate,
    input wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot,
    input wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_age,
    input wire [            `NYK_BUFFERS-1:0] decode_deadline,
    input wire [        `NYK_POST_W*LIFT-1:0] dec_rd_post_a,
    input wire [        `NYK_POST_W*LIFT-1:0] dec_rd_post_b,
    input wire                                check_start,
    input wire [           `NYK_BUF_ID_W-1:0] check_buffer,
    input wire [             `NYK_RATE_W-1:0] check_rate,
    input wire [        `NYK_POST_W*LIFT-1:0] chk_rd_post_a,
    input wire [        `NYK_POST_W*LIFT-1:0] chk_rd_post_b,
    input wire [                    LIFT-1:0] chk_rd_hard_a,
    input wire [                    LIFT-1:0] chk_rd_hard_b,
    input wire [           `NYK_BUF_ID_W-1:0] rot_buffer,
    input wire [              `NYK_COL_W-1:0] rot_column
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam COL_W = `NYK_COL_W;
  localparam COLS = `NYK_BASE_COLS;
  localparam ROWS_A_LANE = 12;  // eight queued and four in write-back
  localparam COUNT_W = 5;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] TAIL_CYCLES = 7;

  wire                decode_done;
  wire [    ID_W-1:0] decode_done_buffer;
  wire [         1:0] dec_wr_valid;
  wire [  2*ID_W-1:0] dec_wr_buffer;
  wire [         1:0] dec_wr_enable_a;
  wire [         1:0] dec_wr_enable_b;

  nyk_dec #(
      .LIFT(LIFT)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_early_stop     (cfg_early_stop),
      .decode_active      (decode_active),
      .decode_start       (decode_start),
      .decode_rate        (decode_rate),
      .decode_slot        (decode_slot),
      .decode_age         (decode_age),
      .decode_deadline    (decode_deadline),
      .decode_done        (decode_done),
      .decode_done_buffer (decode_done_buffer),
      .decode_done_stopped(),
      .dec_rd_valid       (),
      .dec_rd_buffer      (),
      .dec_rd_word_a      (),
      .dec_rd_word_b      (),
      .dec_rd_post_a      (dec_rd_post_a),
      .dec_rd_post_b      (dec_rd_post_b),
      .dec_wr_valid       (dec_wr_valid),
      .dec_wr_buffer      (dec_wr_buffer),
      .dec_wr_enable_a    (dec_wr_enable_a),
      .dec_wr_enable_b    (dec_wr_enable_b),
      .dec_wr_word_a      (),
      .dec_wr_word_b      (),
      .dec_wr_post_a      (),
      .dec_wr_post_b      (),
      .check_start        (check_start),
      .check_buffer       (check_buffer),
      .check_rate         (check_rate),
      .chk_rd_valid       (),
      .chk_rd_word_a      (),
      .chk_rd_word_b      (),
      .chk_rd_post_a      (chk_rd_post_a),
      .chk_rd_post_b      (chk_rd_post_b),
      .chk_rd_hard_a      (chk_rd_hard_a),
      .chk_rd_hard_b      (chk_rd_hard_b),
      .check_done         (),
      .check_done_buffer  (),
      .check_uncorrectable(),
      .check_iterations   (),
      .check_corrected    (),
      .check_bits         (),
      .rot_buffer         (rot_buffer),
      .rot_column         (rot_column),
      .rot_shift          ()
  );

  wire [        1:0] alloc_valid = dut.alloc_valid;
  wire [   ID_W-1:0] alloc_buffer = dut.alloc_buffer;
  wire [        1:0] row_end_valid = dut.row_end_valid;
  wire [ 2*ID_W-1:0] row_end_buffer = dut.row_end_buffer;
  wire [        1:0] lane_rows_full = dut.lane_rows_full;
  wire [        1:0] commit_valid = dut.commit_valid;
  wire [        1:0] commit_used_a = dut.commit_used_a;
  wire [        1:0] commit_used_b = dut.commit_used_b;
  wire [2*COL_W-1:0] commit_column_a = dut.commit_column_a;
  wire [2*COL_W-1:0] commit_column_b = dut.commit_column_b;

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  integer b;
  integer l;

  // FRAMES FROM THE BUFFERS
  // A buffer enters DECODE with decode_start and leaves it only in the cycle
  // after its decode_done, and at most three are in DECODE. Its rate is fixed
  // while it decodes, and its deadline comes only while it is in DECODE, after
  // the cycle of its decode_start.
  reg [BUFFERS-1:0] active_last;
  reg               done_last;
  reg [   ID_W-1:0] done_buffer_last;
  reg [RATE_W*BUFFERS-1:0] rate_last;
  reg [               2:0] active_count;

  always @(posedge clk) begin
    active_last      <= rst ? {BUFFERS{1'b0}} : decode_active;
    done_last        <= !rst && decode_done;
    done_buffer_last <= decode_done_buffer;
    rate_last        <= decode_rate;
  end

  always @(*) begin
    active_count = 3'd0;
    for (b = 0; b < BUFFERS; b = b + 1) active_count = active_count + {2'b00, decode_active[b]};
  end

  always @(*) begin
    if (!rst) begin
      assume (active_count <= `NYK_SLOTS);
      for (b = 0; b < BUFFERS; b = b + 1) begin
        assume (decode_start[b] == (decode_active[b] && !active_last[b]));
        if (active_last[b] && !decode_active[b])
          assume (done_last && done_buffer_last == b[ID_W-1:0]);
        if (decode_active[b]) assume (decode_rate[b*RATE_W+:RATE_W] <= `NYK_RATE_MAX);
        if (decode_active[b] && !decode_start[b])
          assume (decode_rate[b*RATE_W+:RATE_W] == rate_last[b*RATE_W+:RATE_W]);
        if (decode_deadline[b]) assume (decode_active[b] && !decode_start[b]);
      end
    end
  end

  // ROWS HELD BY EACH LANE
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

  // FRAMES IN THE DECODER
  reg [BUFFERS-1:0] decoding;

  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (rst) decoding[b] <= 1'b0;
      else if (decode_start[b]) decoding[b] <= 1'b1;
      else if (decode_done && decode_done_buffer == b[ID_W-1:0]) decoding[b] <= 1'b0;
    end
  end

  // LANE RULES
  always @(*) begin
    if (!rst) begin
      for (l = 0; l < 2; l = l + 1) begin
        assert (lane_total[l] <= ROWS_A_LANE);
        assert (lane_rows_full[l] || lane_total[l] < ROWS_A_LANE);
        for (b = 0; b < BUFFERS; b = b + 1) begin
          if (row_end_valid[l] && row_end_buffer[l*ID_W+:ID_W] == b[ID_W-1:0])
            assert (rows_on[l][b] != {COUNT_W{1'b0}});
        end
        if (commit_valid[l] && commit_used_a[l]) assert (commit_column_a[l*COL_W+:COL_W] < COLS);
        if (commit_valid[l] && commit_used_b[l]) assert (commit_column_b[l*COL_W+:COL_W] < COLS);
      end
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (decode_start[b]) assert (rows_on[0][b] == 0 && rows_on[1][b] == 0);
      end
    end
  end

  // WRITES LAND BY DECODE_DONE
  always @(*) begin
    if (!rst) begin
      for (l = 0; l < 2; l = l + 1) begin
        if (decode_done && dec_wr_valid[l] && (dec_wr_enable_a[l] || dec_wr_enable_b[l]))
          assert (dec_wr_buffer[l*ID_W+:ID_W] != decode_done_buffer);
      end
      if (decode_done) assert (decoding[decode_done_buffer]);
    end
  end

  // INDUCTION STRENGTHENING
  // A row a lane holds is either in its queue or on its way from the queue
  // head to its row end, and a pair in write-back belongs to a row still held.
  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        assert (dut.u_frame.outstanding_reg[b*COUNT_W+:COUNT_W] == rows_on[0][b] + rows_on[1][b]);
        assert (rows_on[0][b] == 0 || rows_on[1][b] == 0);
        if (rows_on[0][b] != 0) assert (!dut.u_frame.lane_reg[b]);
        if (rows_on[1][b] != 0) assert (dut.u_frame.lane_reg[b]);
        if (dut.u_frame.started_reg[b]) assert (decoding[b]);
        if (decoding[b] && !dut.u_frame.started_reg[b])
          assert (decode_done && decode_done_buffer == b[ID_W-1:0]);
        if (!dut.u_frame.started_reg[b]) assert (rows_on[0][b] == 0 && rows_on[1][b] == 0);
        if (decoding[b]) assert (active_last[b]);
      end
    end
  end

  genvar lane;
  genvar entry;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [     3:0] count = dut.g_lane[lane].u_lane.count_reg;
      wire [     2:0] head = dut.g_lane[lane].u_lane.head_reg;
      wire [     2:0] tail = dut.g_lane[lane].u_lane.tail_reg;
      wire [     3:0] position = dut.g_lane[lane].u_lane.position_reg;
      wire [     7:0] ready = dut.g_lane[lane].u_lane.queue_ready_reg;
      wire            gap_blocks = dut.g_lane[lane].u_lane.gap_blocks;
      wire [ID_W-1:0] head_buffer = dut.g_lane[lane].u_lane.head_buffer;
      wire            wb1_valid = dut.g_lane[lane].u_lane.wb1_valid_reg;
      wire            wb1_end = dut.g_lane[lane].u_lane.wb1_row_end_reg;
      wire [ID_W-1:0] wb1_buffer = dut.g_lane[lane].u_lane.wb1_buffer_reg;
      wire            wb2_valid = dut.g_lane[lane].u_lane.wb2_valid_reg;
      wire            wb2_end = dut.g_lane[lane].u_lane.wb2_row_end_reg;
      wire [ID_W-1:0] wb2_buffer = dut.g_lane[lane].u_lane.wb2_buffer_reg;
      wire            wb3_valid = dut.g_lane[lane].u_lane.wb3_valid_reg;
      wire            wb3_end = dut.g_lane[lane].u_lane.wb3_row_end_reg;
      wire [ID_W-1:0] wb3_buffer = dut.g_lane[lane].u_lane.wb3_buffer_reg;
      wire [ID_W-1:0] entry_buffer[0:7];
      wire [     7:0] in_queue;

      for (entry = 0; entry < 8; entry = entry + 1) begin : g_entry
        wire [2:0] offset = entry[2:0] - head;
        assign entry_buffer[entry] = dut.g_lane[lane].u_lane.queue_buffer_reg[entry];
        assign in_queue[entry] = {1'b0, offset} < count;
      end

      reg [COUNT_W-1:0] queued[0:BUFFERS-1];
      reg [COUNT_W-1:0] held[0:BUFFERS-1];
      integer k;
      integer c;

      always @(*) begin
        for (c = 0; c < BUFFERS; c = c + 1) begin
          queued[c] = {COUNT_W{1'b0}};
          for (k = 0; k < 8; k = k + 1)
            queued[c] = queued[c] + (in_queue[k] && entry_buffer[k] == c[ID_W-1:0]);
          held[c] = queued[c] + (wb1_valid && wb1_end && wb1_buffer == c[ID_W-1:0]) +
              (wb2_valid && wb2_end && wb2_buffer == c[ID_W-1:0]) +
              (wb3_valid && wb3_end && wb3_buffer == c[ID_W-1:0]) +
              (row_end_valid[lane] && row_end_buffer[lane*ID_W+:ID_W] == c[ID_W-1:0]);
        end
      end

      always @(*) begin
        if (!rst) begin
          assert (count <= 4'd8);
          assert (tail == head + count[2:0]);
          for (c = 0; c < BUFFERS; c = c + 1) assert (held[c] == rows_on[lane][c]);
          if (wb1_valid && !wb1_end) assert (count != 0 && head_buffer == wb1_buffer);
          if (wb2_valid && !wb2_end) assert (wb1_valid && wb1_buffer == wb2_buffer);
          if (wb3_valid && !wb3_end) assert (wb2_valid && wb2_buffer == wb3_buffer);
          if (gap_blocks) assert (position == 0);
          if (position != 0) assert (count != 0 && ready[head] && wb1_valid && !wb1_end &&
                                     wb1_buffer == head_buffer);
        end
      end
    end
  endgenerate

`ifdef DRAIN
  // DRAIN AFTER THE DEADLINE
  // Once a frame past its deadline has no row left in its lane's queue, the
  // rows still in write-back end and its decode_done follows.
  reg [BUFFERS-1:0] past_deadline;
  reg [BUFFERS-1:0] drained;
  reg [  AGE_W-1:0] drain_age[0:BUFFERS-1];

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1)
      drained[b] = decoding[b] && past_deadline[b] && g_lane[0].queued[b] == 0 &&
          g_lane[1].queued[b] == 0;
  end

  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (rst || decode_start[b] || !decoding[b]) past_deadline[b] <= 1'b0;
      else if (decode_deadline[b]) past_deadline[b] <= 1'b1;
      if (rst || !drained[b]) drain_age[b] <= {AGE_W{1'b0}};
      else if (drain_age[b] != {AGE_W{1'b1}}) drain_age[b] <= drain_age[b] + 1'b1;
    end
  end

  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (drained[b]) assert (drain_age[b] <= TAIL_CYCLES);
        if (past_deadline[b] && dut.u_frame.started_reg[b]) assert (dut.u_frame.deadline_reg[b]);
      end
    end
  end
`endif

endmodule
