// Buffer states and decode slots of nyk_buf, with free unit inputs.
`include "nyk_defs.vh"

module nyk_buf_formal #(
    parameter LIFT = 32
) (
    input wire                          clk,
    input wire                          rst,
    input wire                          fill_start,
    input wire                          col_valid,
    input wire [     `NYK_BUF_ID_W-1:0] col_buffer,
    input wire [        `NYK_COL_W-1:0] col_index,
    input wire [   `NYK_LLR_W*LIFT-1:0] col_llr,
    input wire [              LIFT-1:0] col_hard,
    input wire                          close_valid,
    input wire [     `NYK_BUF_ID_W-1:0] close_buffer,
    input wire [       `NYK_RATE_W-1:0] close_rate,
    input wire                          close_fill,
    input wire [       `NYK_TIME_W-1:0] close_stamp,
    input wire                          abort_valid,
    input wire [     `NYK_BUF_ID_W-1:0] abort_buffer,
    input wire                          decode_done,
    input wire [     `NYK_BUF_ID_W-1:0] decode_done_buffer,
    input wire                          decode_done_stopped,
    input wire                          dec_rd_valid,
    input wire [     `NYK_BUF_ID_W-1:0] dec_rd_buffer,
    input wire [       `NYK_WORD_W-1:0] dec_rd_word_a,
    input wire [       `NYK_WORD_W-1:0] dec_rd_word_b,
    input wire [                   1:0] dec_wr_valid,
    input wire [   2*`NYK_BUF_ID_W-1:0] dec_wr_buffer,
    input wire [                   1:0] dec_wr_enable_a,
    input wire [                   1:0] dec_wr_enable_b,
    input wire [     2*`NYK_WORD_W-1:0] dec_wr_word_a,
    input wire [     2*`NYK_WORD_W-1:0] dec_wr_word_b,
    input wire [2*`NYK_POST_W*LIFT-1:0] dec_wr_post_a,
    input wire [2*`NYK_POST_W*LIFT-1:0] dec_wr_post_b,
    input wire                          chk_rd_valid,
    input wire [       `NYK_WORD_W-1:0] chk_rd_word_a,
    input wire [       `NYK_WORD_W-1:0] chk_rd_word_b,
    input wire                          check_done,
    input wire [     `NYK_BUF_ID_W-1:0] check_done_buffer,
    input wire                          out_rd_valid,
    input wire [        `NYK_COL_W-1:0] out_rd_column
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam SLOTS = `NYK_SLOTS;
  localparam SLOT_W = `NYK_SLOT_W;
  localparam ID_W = `NYK_BUF_ID_W;

  wire [`NYK_TIME_W-1:0] time_now;
  wire [    BUFFERS-1:0] decode_deadline;
  wire                   check_start;
  wire [       ID_W-1:0] check_buffer;
  wire [`NYK_RATE_W-1:0] check_rate;
  wire                   release_start;
  wire [       ID_W-1:0] release_buffer;
  wire [`NYK_RATE_W-1:0] release_rate;
  wire                   release_fill;

  nyk_buf #(
      .LIFT(LIFT)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .time_now           (time_now),
      .fill_start         (fill_start),
      .fill_grant         (),
      .fill_buffer        (),
      .col_valid          (col_valid),
      .col_buffer         (col_buffer),
      .col_index          (col_index),
      .col_llr            (col_llr),
      .col_hard           (col_hard),
      .close_valid        (close_valid),
      .close_buffer       (close_buffer),
      .close_rate         (close_rate),
      .close_fill         (close_fill),
      .close_stamp        (close_stamp),
      .abort_valid        (abort_valid),
      .abort_buffer       (abort_buffer),
      .decode_active      (),
      .decode_start       (),
      .decode_rate        (),
      .decode_slot        (),
      .decode_age         (),
      .decode_deadline    (decode_deadline),
      .decode_done        (decode_done),
      .decode_done_buffer (decode_done_buffer),
      .decode_done_stopped(decode_done_stopped),
      .dec_rd_valid       (dec_rd_valid),
      .dec_rd_buffer      (dec_rd_buffer),
      .dec_rd_word_a      (dec_rd_word_a),
      .dec_rd_word_b      (dec_rd_word_b),
      .dec_rd_post_a      (),
      .dec_rd_post_b      (),
      .dec_wr_valid       (dec_wr_valid),
      .dec_wr_buffer      (dec_wr_buffer),
      .dec_wr_enable_a    (dec_wr_enable_a),
      .dec_wr_enable_b    (dec_wr_enable_b),
      .dec_wr_word_a      (dec_wr_word_a),
      .dec_wr_word_b      (dec_wr_word_b),
      .dec_wr_post_a      (dec_wr_post_a),
      .dec_wr_post_b      (dec_wr_post_b),
      .check_start        (check_start),
      .check_buffer       (check_buffer),
      .check_rate         (check_rate),
      .chk_rd_valid       (chk_rd_valid),
      .chk_rd_word_a      (chk_rd_word_a),
      .chk_rd_word_b      (chk_rd_word_b),
      .chk_rd_post_a      (),
      .chk_rd_post_b      (),
      .chk_rd_hard_a      (),
      .chk_rd_hard_b      (),
      .check_done         (check_done),
      .check_done_buffer  (check_done_buffer),
      .release_start      (release_start),
      .release_buffer     (release_buffer),
      .release_rate       (release_rate),
      .release_fill       (release_fill),
      .out_rd_valid       (out_rd_valid),
      .out_rd_column      (out_rd_column),
      .out_rd_post        (),
      .ev_frame_received  (),
      .ev_fill_received   (),
      .ev_frame_dropped   (),
      .ev_frame_stopped   ()
  );

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // ARCHITECTURE ASSUMPTIONS
  // At most three buffers hold closed frames, so a close never finds three
  // already out of FILL and FREE. The decoder is done by the check slot, and
  // every write of a frame has landed by its decode_done. A write lands the
  // cycle after its control, so no lane gives control for the buffer in the
  // cycle of its decode_done.
  wire [BUFFERS-1:0] closed_mask = dut.decode_mask | dut.wait_mask | dut.check_mask | dut.release_mask;
  reg  [        2:0] closed_count;
  integer b;
  integer c;

  always @(*) begin
    closed_count = 3'd0;
    for (b = 0; b < BUFFERS; b = b + 1) closed_count = closed_count + {2'b00, closed_mask[b]};
  end

  always @(*) begin
    if (!rst && close_valid && dut.fill_mask[close_buffer]) assume (closed_count < SLOTS);
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (!rst) assume (!(dut.check_match[b] && dut.decode_mask[b] && !dut.done_hit[b]));
    end
    for (c = 0; c < 2; c = c + 1) begin
      if (!rst && decode_done && dec_wr_valid[c] && (dec_wr_enable_a[c] || dec_wr_enable_b[c]))
        assume (dec_wr_buffer[c*ID_W+:ID_W] != decode_done_buffer);
    end
  end

  // EXACTLY ONE STATE
  reg [5:0] state_bits[0:BUFFERS-1];
  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      state_bits[b] = {
        dut.free_mask[b],
        dut.fill_mask[b],
        dut.decode_mask[b],
        dut.wait_mask[b],
        dut.check_mask[b],
        dut.release_mask[b]
      };
    end
  end

  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        assert (state_bits[b] != 6'd0 && (state_bits[b] & (state_bits[b] - 6'd1)) == 6'd0);
      end
    end
  end

  // ONE FRAME A SLOT
  reg [SLOTS-1:0] slots_held;
  always @(*) begin
    slots_held = {SLOTS{1'b0}};
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (dut.decode_mask[b]) slots_held = slots_held | ({{(SLOTS - 1) {1'b0}}, 1'b1} << dut.slot_reg[b*SLOT_W+:SLOT_W]);
    end
  end

  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (dut.decode_mask[b]) assert (dut.slot_reg[b*SLOT_W+:SLOT_W] < SLOTS);
        for (c = 0; c < BUFFERS; c = c + 1) begin
          if (b != c && dut.decode_mask[b] && dut.decode_mask[c])
            assert (dut.slot_reg[b*SLOT_W+:SLOT_W] != dut.slot_reg[c*SLOT_W+:SLOT_W]);
        end
      end
      assert (dut.slot_busy_reg == slots_held);
    end
  end

  // ONLY THE OWNER'S PORT
  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (dut.sync_write[b]) assert (dut.fill_mask[b]);
        if (dut.lane_write_a[2*b] || dut.lane_write_a[2*b+1] ||
            dut.lane_write_b[2*b] || dut.lane_write_b[2*b+1])
          assert (dut.decode_mask[b]);
        if (dut.dec_read[b]) assert (dut.decode_mask[b]);
        if (dut.chk_read[b]) assert (dut.check_mask[b]);
        if (dut.out_read[b]) assert (dut.release_mask[b]);
      end
    end
  end

`ifdef RELEASE_ORDER
  // TIMING ASSUMPTIONS
  // A closing frame's release time lies ahead of its close and at most 1296
  // cycles after that of the frame kept before it, while that frame is held.
  // It may come earlier, which the spacing guard must catch. The check engine
  // is done before the release slot.
  localparam TIME_W = `NYK_TIME_W;
  localparam [TIME_W-1:0] DEADLINE_AHEAD = `NYK_DEADLINE_LEAD + 1;
  localparam [TIME_W-1:0] CHECK_AHEAD = `NYK_CHECK_LEAD + 1;
  localparam [TIME_W-1:0] RELEASE_AHEAD = (3 * LIFT / 8 - 1) + `NYK_OUT_PIPE + 1;
  localparam [TIME_W-1:0] MIN_AHEAD = `NYK_DEADLINE_LEAD + 2;
  localparam [TIME_W-1:0] MAX_AHEAD = `NYK_LATENCY_BASE + 8 * `NYK_LATENCY_STEP;
  localparam [TIME_W-1:0] RELEASE_GAP = 200;

  wire [TIME_W-1:0] now = dut.time_now_reg;
  wire [TIME_W-1:0] new_ahead = dut.close_release_time - now;
  reg  [TIME_W-1:0] ahead[0:BUFFERS-1];
  reg  [TIME_W-1:0] youngest_time;
  reg               youngest_live;
  wire [TIME_W-1:0] gap_to_youngest = dut.close_release_time - youngest_time;
  wire              closing = !rst && close_valid && dut.fill_mask[close_buffer] &&
                              !(abort_valid && abort_buffer == close_buffer);
  wire              too_soon = youngest_live && $signed(gap_to_youngest) < $signed({1'b0, RELEASE_GAP});
  reg  [BUFFERS-1:0] youngest_mask;

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) ahead[b] = dut.release_time_reg[b*TIME_W+:TIME_W] - now;
  end

  // SEQUENCE OF CLOSES AND RELEASES
  reg [2:0] close_count;
  reg [2:0] release_count;
  reg [2:0] sequence_of[0:BUFFERS-1];
  reg [BUFFERS-1:0] released;
  reg [2:0] rank[0:BUFFERS-1];
  reg [2:0] waiting_count;

  always @(*) begin
    waiting_count = 3'd0;
    for (b = 0; b < BUFFERS; b = b + 1) begin
      rank[b] = sequence_of[b] - release_count;
      waiting_count = waiting_count + {2'b00, closed_mask[b] && !released[b]};
    end
    youngest_live = 1'b0;
    youngest_time = {TIME_W{1'b0}};
    youngest_mask = {BUFFERS{1'b0}};
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (closed_mask[b] && sequence_of[b] == close_count - 3'd1) begin
        youngest_live = 1'b1;
        youngest_time = dut.release_time_reg[b*TIME_W+:TIME_W];
        youngest_mask[b] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      close_count   <= 3'd0;
      release_count <= 3'd0;
      released      <= {BUFFERS{1'b0}};
    end else begin
      if (|dut.enter_decode) close_count <= close_count + 3'd1;
      if (|dut.release_fire) release_count <= release_count + 3'd1;
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (dut.enter_decode[b]) begin
          sequence_of[b] <= close_count;
          released[b]    <= 1'b0;
        end
        if (dut.release_fire[b]) released[b] <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (!rst) begin
      if (closing) begin
        assume (new_ahead >= MIN_AHEAD && new_ahead <= MAX_AHEAD);
        if (youngest_live) assume ($signed(gap_to_youngest) <= $signed({1'b0, MAX_AHEAD}));
      end
      for (b = 0; b < BUFFERS; b = b + 1) begin
        assume (!(dut.check_mask[b] && dut.release_match[b] && !dut.checked_hit[b]));
      end
    end
  end

  // ORDER AND EXACTLY ONCE
  // A closed frame is released once, in close order, before its buffer is
  // freed. A start that found no buffer counts as dropped in the next cycle,
  // and a close that came too soon in the cycle after that.
  reg start_dropped_last;
  reg close_dropped_last;
  reg close_dropped_before;
  always @(posedge clk) begin
    start_dropped_last   <= !rst && fill_start && !dut.any_free;
    close_dropped_last   <= closing && too_soon;
    close_dropped_before <= !rst && close_dropped_last;
  end

  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (dut.release_fire[b]) assert (closed_mask[b] && !released[b] && rank[b] == 3'd0);
        if (dut.free_fire[b]) assert (released[b]);
        if (dut.abort_hit[b]) assert (!closed_mask[b]);
        for (c = 0; c < BUFFERS; c = c + 1) begin
          if (b != c) assert (!(dut.release_fire[b] && dut.release_fire[c]));
        end
      end
      assert (dut.ev_frame_dropped_reg == (start_dropped_last || close_dropped_before));
      assert (!(start_dropped_last && close_dropped_before));

      // SPACING OF KEPT FRAMES
      if (closing) begin
        assert (|dut.enter_decode == !too_soon);
        if (|dut.enter_decode && youngest_live)
          assert (gap_to_youngest >= RELEASE_GAP && gap_to_youngest <= MAX_AHEAD);
      end

      // A frame reaches its check slot at R - 170 and its release at R - RELEASE_LEAD
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if ((dut.decode_mask[b] || dut.wait_mask[b]) && ahead[b] == CHECK_AHEAD) assert (dut.check_fire[b]);
        if (dut.check_fire[b]) assert (ahead[b] == CHECK_AHEAD);
        if (closed_mask[b] && !released[b] && ahead[b] == RELEASE_AHEAD) assert (dut.release_fire[b]);
      end
    end
  end

  // INDUCTION STRENGTHENING
  always @(*) begin
    if (!rst) begin
      assert (dut.deadline_probe_reg - now == DEADLINE_AHEAD);
      assert (dut.check_probe_reg - now == CHECK_AHEAD);
      assert (dut.release_probe_reg - now == RELEASE_AHEAD);
      assert (close_count - release_count <= 3'd4);
      assert (dut.kept_buffer_reg == youngest_mask);
      if (youngest_live) assert (dut.kept_release_reg == youngest_time);
      assert (dut.close_drop_last_reg == close_dropped_last);
      assert (waiting_count == close_count - release_count);
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (closed_mask[b]) begin
          assert (ahead[b] <= MAX_AHEAD);
          assert (close_count - sequence_of[b] - 3'd1 < closed_count);
          if (released[b]) assert (rank[b] >= 3'd4);
          else assert (rank[b] < close_count - release_count);
        end
        if (dut.decode_mask[b] || dut.wait_mask[b]) assert (ahead[b] >= CHECK_AHEAD && !released[b]);
        if (dut.check_mask[b]) assert (ahead[b] >= RELEASE_AHEAD && ahead[b] < CHECK_AHEAD && !released[b]);
        if (dut.release_mask[b]) begin
          assert (ahead[b] < CHECK_AHEAD);
          assert (released[b] == (ahead[b] < RELEASE_AHEAD));
        end
        for (c = 0; c < BUFFERS; c = c + 1) begin
          if (b != c && closed_mask[b] && closed_mask[c]) begin
            assert (sequence_of[b] != sequence_of[c]);
            if (close_count - sequence_of[b] > close_count - sequence_of[c])
              assert (ahead[c] > ahead[b] && ahead[c] - ahead[b] >= RELEASE_GAP);
          end
        end
      end
    end
  end
`endif

`ifdef RELEASE_TIME
  // RELEASE TIME FROM STAMP AND RATE
  // The wrapper keeps the stamp, rate and fill flag of every closed frame and
  // forms its release time R = stamp + 2F(e) + 128 with F(e) = 456 + 16e, all
  // modulo 2^16. Rates above 8 are left free and follow the same formula.
  localparam [15:0] DEADLINE_LEAD = 200;
  localparam [15:0] CHECK_LEAD = 170;
  localparam [15:0] OUTPUT_LEAD = (3 * LIFT / 8 - 1) + 8;
  localparam [15:0] NEAREST = 202;
  localparam [15:0] FARTHEST = 1296;
  localparam [15:0] SPACING = 200;

  function [15:0] latency;
    input [3:0] rate;
    begin
      latency = 16'd2 * (16'd456 + 16'd16 * {12'd0, rate}) + 16'd128;
    end
  endfunction

  reg  [15:0] stamp_of[0:BUFFERS-1];
  reg  [ 3:0] rate_of[0:BUFFERS-1];
  reg         fill_of[0:BUFFERS-1];
  reg  [15:0] due[0:BUFFERS-1];
  reg  [15:0] lead[0:BUFFERS-1];
  wire [15:0] close_due = close_stamp + latency(close_rate);
  wire        closing = !rst && close_valid && dut.fill_mask[close_buffer] &&
                        !(abort_valid && abort_buffer == close_buffer);

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      due[b]  = stamp_of[b] + latency(rate_of[b]);
      lead[b] = due[b] - time_now;
    end
  end

  always @(posedge clk) begin
    if (closing) begin
      stamp_of[close_buffer] <= close_stamp;
      rate_of[close_buffer]  <= close_rate;
      fill_of[close_buffer]  <= close_fill;
    end
  end

  // TIMING ASSUMPTIONS
  // A frame closes 202 to 1296 cycles before its release time, which is at
  // most 1296 cycles after that of any frame still held and may be earlier.
  // The check engine is done before the release slot.
  wire [15:0] close_lead = close_due - time_now;
  reg  [ 1:0] kept_id;
  always @(*) begin
    kept_id = 2'd0;
    for (b = 0; b < BUFFERS; b = b + 1) if (dut.kept_buffer_reg[b]) kept_id = b[1:0];
  end
  always @(*) begin
    if (closing) begin
      assume (close_lead >= NEAREST && close_lead <= FARTHEST);
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (closed_mask[b]) assume ($signed(close_due - due[b]) <= $signed(FARTHEST));
      end
    end
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (!rst && dut.check_mask[b] && lead[b] == OUTPUT_LEAD + 16'd1)
        assume (check_done && check_done_buffer == b);
    end
  end

  // RELEASE TIME HELD
  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (closed_mask[b]) assert (dut.release_time_reg[b*16+:16] == due[b]);
      end
    end
  end

  // SPACING OF KEPT FRAMES
  // A close that enters DECODE has its R 200 to 1296 cycles after that of
  // every frame still held.
  always @(*) begin
    if (closing && dut.enter_decode[close_buffer]) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (closed_mask[b]) assert (close_due - due[b] >= SPACING && close_due - due[b] <= FARTHEST);
      end
    end
  end

  // SLOTS AT THEIR OFFSETS
  // Every pulse names a frame whose time has come, and every frame that
  // reaches a slot gets its pulse in that cycle.
  reg [BUFFERS-1:0] deadline_owed;
  reg [BUFFERS-1:0] check_owed;
  reg [BUFFERS-1:0] release_owed;
  reg [BUFFERS-1:0] free_owed;

  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      deadline_owed[b] <= !rst && dut.decode_mask[b] && !(decode_done && decode_done_buffer == b) &&
                          lead[b] == DEADLINE_LEAD + 16'd1;
      check_owed[b]    <= !rst && (dut.decode_mask[b] || dut.wait_mask[b]) && lead[b] == CHECK_LEAD + 16'd1;
      release_owed[b]  <= !rst && (dut.check_mask[b] || dut.release_mask[b]) && lead[b] == OUTPUT_LEAD + 16'd1;
      free_owed[b]     <= !rst && dut.release_mask[b] && lead[b] == 16'd0;
    end
  end

  always @(*) begin
    if (!rst) begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (decode_deadline[b]) assert (dut.decode_mask[b] && lead[b] == DEADLINE_LEAD);
        if (deadline_owed[b]) assert (decode_deadline[b]);
        if (check_owed[b]) assert (check_start && check_buffer == b);
        if (release_owed[b]) assert (release_start && release_buffer == b);
        if (free_owed[b]) assert (dut.free_mask[b]);
      end
      if (check_start) begin
        assert (dut.check_mask[check_buffer] && lead[check_buffer] == CHECK_LEAD);
        assert (check_rate == rate_of[check_buffer]);
      end
      if (release_start) begin
        assert (dut.release_mask[release_buffer] && lead[release_buffer] == OUTPUT_LEAD);
        assert (release_rate == rate_of[release_buffer] && release_fill == fill_of[release_buffer]);
      end
    end
  end

  // INDUCTION STRENGTHENING
  always @(*) begin
    if (!rst) begin
      assert (dut.deadline_probe_reg - time_now == DEADLINE_LEAD + 16'd1);
      assert (dut.check_probe_reg - time_now == CHECK_LEAD + 16'd1);
      assert (dut.release_probe_reg - time_now == OUTPUT_LEAD + 16'd1);
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (closed_mask[b]) begin
          assert (lead[b] <= FARTHEST);
          assert (dut.rate_reg[b*4+:4] == rate_of[b] && dut.fill_reg[b] == fill_of[b]);
        end
        if (dut.decode_mask[b] || dut.wait_mask[b]) assert (lead[b] > CHECK_LEAD);
        if (dut.check_mask[b]) assert (lead[b] > OUTPUT_LEAD && lead[b] <= CHECK_LEAD);
        if (dut.release_mask[b]) assert (lead[b] <= CHECK_LEAD);
        for (c = 0; c < BUFFERS; c = c + 1) begin
          if (b != c && closed_mask[b] && closed_mask[c]) assert (due[b] - due[c] >= SPACING);
        end
        if (closed_mask[b] && !dut.kept_buffer_reg[b]) begin
          assert (|(dut.kept_buffer_reg & closed_mask));
          assert (dut.kept_release_reg - due[b] >= SPACING && dut.kept_release_reg - due[b] <= FARTHEST);
        end
      end
      assert ((dut.kept_buffer_reg & (dut.kept_buffer_reg - 4'd1)) == 4'd0);
      if (|dut.kept_buffer_reg) assert (|(dut.kept_buffer_reg & closed_mask) && dut.kept_release_reg == due[kept_id]);
    end
  end
`endif

endmodule
