// Receive synchroniser: frame search, lock, rate tracking and column writes.
`include "nyk_defs.vh"

module nyk_sync #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [       `NYK_LLR_BUS_W-1:0] s_llr_data,
    input  wire                             s_llr_valid,
    input  wire [`NYK_HUNT_THRESHOLD_W-1:0] cfg_hunt_threshold,
    input  wire                             cfg_shaped,
    input  wire [   `NYK_SHAPE_PRIOR_W-1:0] cfg_prior,
    input  wire [          `NYK_TIME_W-1:0] time_now,
    output wire                             fill_start,
    input  wire                             fill_grant,
    input  wire [        `NYK_BUF_ID_W-1:0] fill_buffer,
    output reg                              col_valid,
    output reg  [        `NYK_BUF_ID_W-1:0] col_buffer,
    output reg  [           `NYK_COL_W-1:0] col_index,
    output reg  [      LIFT*`NYK_LLR_W-1:0] col_llr,
    output reg  [                 LIFT-1:0] col_hard,
    output reg                              close_valid,
    output reg  [        `NYK_BUF_ID_W-1:0] close_buffer,
    output reg  [          `NYK_RATE_W-1:0] close_rate,
    output reg                              close_fill,
    output reg  [          `NYK_TIME_W-1:0] close_stamp,
    output reg                              abort_valid,
    output reg  [        `NYK_BUF_ID_W-1:0] abort_buffer,
    output wire                             rx_locked,
    output wire [          `NYK_RATE_W-1:0] rx_rate,
    output wire [          `NYK_RATE_W-1:0] peer_request,
    output wire                             ev_cw_failed,
    output wire                             ev_header_missed,
    output wire                             ev_lock_lost,
    output wire                             ev_rx_rate_change
);

  localparam SEQ_W = 12;
  localparam LANES = `NYK_LINE_W;
  localparam LLR_W = `NYK_LLR_W;
  localparam BEAT_W = `NYK_LLR_BUS_W;
  localparam TIME_W = `NYK_TIME_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam BUF_W = `NYK_BUF_ID_W;
  localparam COL_W = `NYK_COL_W;
  localparam FIELDS_W = `NYK_CW_FIELDS_W;
  localparam OFFSET_W = `NYK_OFFSET_W;
  localparam SYNC_LANES = `NYK_SYNC_LANES;
  localparam COLUMN_W = LIFT * LLR_W;
  localparam JOINED_W = OFFSET_W + 1;  // lane index into two joined beats
  localparam [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam [LLR_W-1:0] LLR_LEAST = LLR_MOST_NEGATIVE + 1'b1;
  localparam [JOINED_W-1:0] NEXT_BEAT = LANES;
  localparam SHAPE_W = 1 + `NYK_SHAPE_PRIOR_W;
  localparam DATA_W = 1 + BEAT_W + SHAPE_W + TIME_W;
  localparam LOW_W = COLUMN_W - BEAT_W;  // staged part of a standard column

  // The data waits for the hunter (four stages after its history), the tracker
  // command register and the late start of a frame behind an aborted copy, so
  // a frame's lane is set up before its first code beat arrives.
  localparam DATA_DELAY = 11;
  localparam RING_DEPTH = DATA_DELAY - 1;

  // INPUT STAGE
  reg in_valid_reg;
  reg [BEAT_W-1:0] in_llr_reg;
  reg [SEQ_W-1:0] in_seq_reg;
  reg [TIME_W-1:0] in_stamp_reg;
  reg [SHAPE_W-1:0] in_shape_reg;  // SHAPED and PRIOR as the beat was on s_llr
  reg [SEQ_W-1:0] seq_count_reg;
  reg [BEAT_W-1:0] clipped_llr;
  reg [LLR_W-1:0] raw_llr;
  integer lane;

  // -16 is read as -15
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      raw_llr = s_llr_data[lane*LLR_W+:LLR_W];
      clipped_llr[lane*LLR_W+:LLR_W] = (raw_llr == LLR_MOST_NEGATIVE) ? LLR_LEAST : raw_llr;
    end
  end

  always @(posedge clk) begin
    in_llr_reg   <= clipped_llr;
    in_stamp_reg <= time_now;
    in_shape_reg <= {cfg_shaped, cfg_prior};
    in_seq_reg   <= seq_count_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg  <= 1'b0;
      seq_count_reg <= {SEQ_W{1'b0}};
    end else begin
      in_valid_reg <= s_llr_valid;
      if (s_llr_valid) seq_count_reg <= seq_count_reg + 1'b1;
    end
  end

  // HUNTER
  wire result_valid;
  wire [SEQ_W-1:0] result_seq;
  wire lock_good;
  wire lock_fill;
  wire lock_cw_valid;
  wire [FIELDS_W-1:0] lock_cw;
  wire first_valid;
  wire [OFFSET_W-1:0] first_offset;
  wire [FIELDS_W-1:0] first_cw;
  wire after_valid;
  wire [OFFSET_W-1:0] after_offset;
  wire [FIELDS_W-1:0] after_cw;
  wire [OFFSET_W-1:0] lock_offset;

  nyk_sync_hunter #(
      .SEQ_W(SEQ_W)
  ) u_hunter (
      .clk               (clk),
      .rst               (rst),
      .beat_valid        (in_valid_reg),
      .beat_llr          (in_llr_reg),
      .beat_seq          (in_seq_reg),
      .cfg_hunt_threshold(cfg_hunt_threshold),
      .lock_offset       (lock_offset),
      .result_valid      (result_valid),
      .result_seq        (result_seq),
      .lock_good         (lock_good),
      .lock_fill         (lock_fill),
      .lock_cw_valid     (lock_cw_valid),
      .lock_cw           (lock_cw),
      .first_valid       (first_valid),
      .first_offset      (first_offset),
      .first_cw          (first_cw),
      .after_valid       (after_valid),
      .after_offset      (after_offset),
      .after_cw          (after_cw)
  );

  // TRACKER
  wire start_valid;
  wire start_lane;
  wire [SEQ_W-1:0] start_seq;
  wire start_fill;
  wire start_abort;
  wire [SYNC_LANES-1:0] decide_valid;
  wire [SYNC_LANES*RATE_W-1:0] decide_rate;
  wire [SYNC_LANES-1:0] drop_valid;

  nyk_sync_tracker #(
      .LIFT (LIFT),
      .SEQ_W(SEQ_W)
  ) u_tracker (
      .clk              (clk),
      .rst              (rst),
      .result_valid     (result_valid),
      .result_seq       (result_seq),
      .lock_good        (lock_good),
      .lock_fill        (lock_fill),
      .lock_cw_valid    (lock_cw_valid),
      .lock_cw          (lock_cw),
      .first_valid      (first_valid),
      .first_offset     (first_offset),
      .first_cw         (first_cw),
      .after_valid      (after_valid),
      .after_offset     (after_offset),
      .after_cw         (after_cw),
      .lock_offset      (lock_offset),
      .start_valid      (start_valid),
      .start_lane       (start_lane),
      .start_seq        (start_seq),
      .start_fill       (start_fill),
      .start_abort      (start_abort),
      .decide_valid     (decide_valid),
      .decide_rate      (decide_rate),
      .drop_valid       (drop_valid),
      .rx_locked        (rx_locked),
      .rx_rate          (rx_rate),
      .peer_request     (peer_request),
      .ev_cw_failed     (ev_cw_failed),
      .ev_header_missed (ev_header_missed),
      .ev_lock_lost     (ev_lock_lost),
      .ev_rx_rate_change(ev_rx_rate_change)
  );

  assign fill_start = start_valid;

  // DATA DELAY
  // The delay is a ring written in place with a registered read, because a
  // shift line needs hold buffers on every stage. The word at the write
  // pointer is read in the cycle before it is overwritten, so the ring holds
  // one word less than the delay.
  reg [RING_DEPTH-1:0] ring_pointer_reg;  // one-hot
  reg [DATA_W-1:0] ring_reg[0:RING_DEPTH-1];
  reg [DATA_W-1:0] ring_word;
  reg [DATA_W-1:0] delay_reg;
  wire [DATA_W-1:0] delay_in = {in_valid_reg, in_llr_reg, in_shape_reg, in_stamp_reg};
  integer entry;

  always @(*) begin
    ring_word = {DATA_W{1'b0}};
    for (entry = 0; entry < RING_DEPTH; entry = entry + 1) begin
      ring_word = ring_word | ({DATA_W{ring_pointer_reg[entry]}} & ring_reg[entry]);
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < RING_DEPTH; entry = entry + 1) begin
      if (ring_pointer_reg[entry]) ring_reg[entry] <= delay_in;
    end
    delay_reg <= ring_word;
    if (rst) begin
      for (entry = 0; entry < RING_DEPTH; entry = entry + 1) ring_reg[entry][DATA_W-1] <= 1'b0;
      delay_reg[DATA_W-1] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) ring_pointer_reg <= {{(RING_DEPTH - 1) {1'b0}}, 1'b1};
    else ring_pointer_reg <= {ring_pointer_reg[RING_DEPTH-2:0], ring_pointer_reg[RING_DEPTH-1]};
  end

  wire delay_valid = delay_reg[DATA_W-1];
  wire [BEAT_W-1:0] delay_llr = delay_reg[DATA_W-2-:BEAT_W];
  wire [SHAPE_W-1:0] delay_shape = delay_reg[TIME_W+:SHAPE_W];
  wire [TIME_W-1:0] delay_stamp = delay_reg[TIME_W-1:0];

  // REALIGN
  // A frame at lane offset o > 0 takes lanes o..15 of one beat and 0..o-1 of
  // the next, so its beats are formed one stream beat late.
  reg [BEAT_W-1:0] previous_llr_reg;
  reg aligned_valid_reg;
  reg [BEAT_W-1:0] aligned_llr_reg;
  reg [SEQ_W-1:0] aligned_seq_reg;
  reg [TIME_W-1:0] aligned_stamp_reg;
  reg [SHAPE_W-1:0] previous_shape_reg;
  reg [SHAPE_W-1:0] aligned_shape_reg;  // setting as the beat of aligned lane 0 was on s_llr
  wire [2*BEAT_W-1:0] joined_llr = {delay_llr, previous_llr_reg};
  wire [JOINED_W-1:0] aligned_first =
      (lock_offset == {OFFSET_W{1'b0}}) ? NEXT_BEAT : {1'b0, lock_offset};
  wire [LLR_W-1:0] joined_lane[0:2*LANES-1];
  wire [BEAT_W-1:0] aligned_llr;

  genvar position;
  generate
    for (position = 0; position < 2 * LANES; position = position + 1) begin : g_joined
      assign joined_lane[position] = joined_llr[position*LLR_W+:LLR_W];
    end
    for (position = 0; position < LANES; position = position + 1) begin : g_aligned
      localparam [JOINED_W-1:0] STEP = position;
      wire [JOINED_W-1:0] source = aligned_first + STEP;
      assign aligned_llr[position*LLR_W+:LLR_W] = joined_lane[source];
    end
  endgenerate

  always @(posedge clk) begin
    if (delay_valid) begin
      previous_llr_reg   <= delay_llr;
      previous_shape_reg <= delay_shape;
    end
    aligned_shape_reg <= (lock_offset == {OFFSET_W{1'b0}}) ? delay_shape : previous_shape_reg;
    aligned_llr_reg   <= aligned_llr;
    aligned_stamp_reg <= delay_stamp;
  end

  // The sequence number of a beat is the count of valid beats since reset, so
  // it is counted again here rather than carried through the delay.
  always @(posedge clk) begin
    if (rst) begin
      aligned_valid_reg <= 1'b0;
      aligned_seq_reg   <= {SEQ_W{1'b0}};
    end else begin
      aligned_valid_reg <= delay_valid;
      if (aligned_valid_reg) aligned_seq_reg <= aligned_seq_reg + 1'b1;
    end
  end

  // LANES
  wire [SYNC_LANES-1:0] lane_column;
  wire [SYNC_LANES-1:0] lane_amplitude;
  wire [SYNC_LANES*BUF_W-1:0] lane_buffer;
  wire [SYNC_LANES*COL_W-1:0] lane_index;
  wire [SYNC_LANES*COLUMN_W-1:0] lane_llr;
  wire [SYNC_LANES*LIFT-1:0] lane_hard;
  wire [SYNC_LANES*LOW_W-1:0] lane_stage;
  wire [SYNC_LANES-1:0] lane_sign;
  wire [SYNC_LANES-1:0] lane_sign_busy;
  wire [SYNC_LANES*BUF_W-1:0] lane_sign_buffer;
  wire [SYNC_LANES*COL_W-1:0] lane_sign_index;
  wire [SYNC_LANES*COLUMN_W-1:0] lane_sign_llr;
  wire [SYNC_LANES-1:0] finish_valid;
  wire [SYNC_LANES-1:0] finish_close;
  wire [SYNC_LANES*BUF_W-1:0] finish_buffer;
  wire [SYNC_LANES*RATE_W-1:0] finish_rate;
  wire [SYNC_LANES-1:0] finish_fill;
  wire [SYNC_LANES*TIME_W-1:0] finish_stamp;
  reg [SYNC_LANES-1:0] finish_taken;

  genvar index;
  generate
    for (index = 0; index < SYNC_LANES; index = index + 1) begin : g_lane
      nyk_sync_lane #(
          .LIFT (LIFT),
          .SEQ_W(SEQ_W)
      ) u_lane (
          .clk             (clk),
          .rst             (rst),
          .arm             (start_valid && (start_lane == index)),
          .arm_granted     (fill_grant),
          .arm_buffer      (fill_buffer),
          .arm_seq         (start_seq),
          .arm_fill        (start_fill),
          .arm_abort       (start_abort),
          .decide          (decide_valid[index]),
          .decide_rate     (decide_rate[index*RATE_W+:RATE_W]),
          .drop            (drop_valid[index]),
          .beat_valid      (aligned_valid_reg),
          .beat_llr        (aligned_llr_reg),
          .beat_seq        (aligned_seq_reg),
          .beat_stamp      (aligned_stamp_reg),
          .beat_shaped     (aligned_shape_reg[SHAPE_W-1]),
          .beat_prior      (aligned_shape_reg[SHAPE_W-2:0]),
          .column_valid    (lane_column[index]),
          .column_amplitude(lane_amplitude[index]),
          .column_buffer   (lane_buffer[index*BUF_W+:BUF_W]),
          .column_index    (lane_index[index*COL_W+:COL_W]),
          .column_llr      (lane_llr[index*COLUMN_W+:COLUMN_W]),
          .column_hard     (lane_hard[index*LIFT+:LIFT]),
          .column_stage    (lane_stage[index*LOW_W+:LOW_W]),
          .sign_valid      (lane_sign[index]),
          .sign_busy       (lane_sign_busy[index]),
          .sign_buffer     (lane_sign_buffer[index*BUF_W+:BUF_W]),
          .sign_index      (lane_sign_index[index*COL_W+:COL_W]),
          .sign_llr        (lane_sign_llr[index*COLUMN_W+:COLUMN_W]),
          .finish_valid    (finish_valid[index]),
          .finish_close    (finish_close[index]),
          .finish_buffer   (finish_buffer[index*BUF_W+:BUF_W]),
          .finish_rate     (finish_rate[index*RATE_W+:RATE_W]),
          .finish_fill     (finish_fill[index]),
          .finish_stamp    (finish_stamp[index*TIME_W+:TIME_W]),
          .finish_taken    (finish_taken[index])
      );
    end
  endgenerate

  // COLUMN WRITE
  // One column a cycle reaches the buffers. A column left over from the
  // cycle before goes first, then a due sign column, then an amplitude
  // column, and a standard column ending now takes what is left. A standard
  // column that finds the cycle taken waits one cycle with only its last beat
  // kept, because the lane overwrites its first staged beat at the earliest at
  // the end of that cycle. Two lanes end columns on one beat only while a
  // tentative frame is written, at Z below 256, and then at most one column
  // has to wait.
  reg pending_valid_reg;
  reg pending_lane_reg;
  reg [BUF_W-1:0] pending_buffer_reg;
  reg [COL_W-1:0] pending_index_reg;
  reg [BEAT_W-1:0] pending_llr_reg;
  wire sign_pick = lane_sign[1];
  wire [SYNC_LANES-1:0] amplitude_live = lane_column & lane_amplitude;
  wire amplitude_pick = amplitude_live[1];
  wire [SYNC_LANES-1:0] standard_live = lane_column & ~lane_amplitude;
  wire slot_taken = pending_valid_reg || (|lane_sign) || (|amplitude_live);
  wire standard_pick = !standard_live[0];
  wire standard_now = !slot_taken && (|standard_live);
  wire [SYNC_LANES-1:0] standard_wait = slot_taken ? standard_live :
      {standard_live[1] && standard_live[0], 1'b0};
  wire wait_lane = standard_wait[1];
  wire [LOW_W-1:0] pending_stage = lane_stage[pending_lane_reg*LOW_W+:LOW_W];
  reg [COLUMN_W-1:0] write_llr;
  reg [LIFT-1:0] write_hard;
  reg write_amplitude;
  reg [LLR_W-1:0] write_lane;
  integer bit_index;

  always @(*) begin
    write_amplitude = 1'b0;
    if (pending_valid_reg) write_llr = {pending_llr_reg, pending_stage};
    else if (|lane_sign) write_llr = lane_sign_llr[sign_pick*COLUMN_W+:COLUMN_W];
    else if (|amplitude_live) begin
      write_llr = lane_llr[amplitude_pick*COLUMN_W+:COLUMN_W];
      write_amplitude = 1'b1;
    end else write_llr = lane_llr[standard_pick*COLUMN_W+:COLUMN_W];
    for (bit_index = 0; bit_index < LIFT; bit_index = bit_index + 1) begin
      write_lane = write_llr[bit_index*LLR_W+:LLR_W];
      write_hard[bit_index] = write_lane[LLR_W-1] || (write_lane == {LLR_W{1'b0}});
    end
    if (write_amplitude) write_hard = lane_hard[amplitude_pick*LIFT+:LIFT];
  end

  always @(posedge clk) begin
    col_llr  <= write_llr;
    col_hard <= write_hard;
    if (pending_valid_reg) begin
      col_buffer <= pending_buffer_reg;
      col_index  <= pending_index_reg;
    end else if (|lane_sign) begin
      col_buffer <= lane_sign_buffer[sign_pick*BUF_W+:BUF_W];
      col_index  <= lane_sign_index[sign_pick*COL_W+:COL_W];
    end else if (|amplitude_live) begin
      col_buffer <= lane_buffer[amplitude_pick*BUF_W+:BUF_W];
      col_index  <= lane_index[amplitude_pick*COL_W+:COL_W];
    end else begin
      col_buffer <= lane_buffer[standard_pick*BUF_W+:BUF_W];
      col_index  <= lane_index[standard_pick*COL_W+:COL_W];
    end
    pending_lane_reg   <= wait_lane;
    pending_buffer_reg <= lane_buffer[wait_lane*BUF_W+:BUF_W];
    pending_index_reg  <= lane_index[wait_lane*COL_W+:COL_W];
    pending_llr_reg    <= lane_llr[wait_lane*COLUMN_W+LOW_W+:BEAT_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      col_valid <= 1'b0;
      pending_valid_reg <= 1'b0;
    end else begin
      col_valid <= slot_taken || standard_now;
      pending_valid_reg <= |standard_wait;
    end
  end

  // CLOSE AND ABORT
  // A lane holds its record while one of its columns is still to be written,
  // so the buffer unit never sees a write after the close or abort of that
  // buffer.
  wire [SYNC_LANES-1:0] pending_of_lane = {
    pending_valid_reg && pending_lane_reg, pending_valid_reg && !pending_lane_reg
  };
  wire [SYNC_LANES-1:0] record_clear = ~pending_of_lane & ~lane_sign_busy;
  wire [SYNC_LANES-1:0] close_ready = finish_valid & finish_close & record_clear;
  wire [SYNC_LANES-1:0] abort_ready = finish_valid & ~finish_close & record_clear;
  wire close_pick = ~close_ready[0];
  wire abort_pick = ~abort_ready[0];

  always @(*) begin
    finish_taken = {SYNC_LANES{1'b0}};
    if (|close_ready) finish_taken[close_pick] = 1'b1;
    if (|abort_ready) finish_taken[abort_pick] = 1'b1;
  end

  always @(posedge clk) begin
    close_buffer <= finish_buffer[close_pick*BUF_W+:BUF_W];
    close_rate   <= finish_rate[close_pick*RATE_W+:RATE_W];
    close_fill   <= finish_fill[close_pick];
    close_stamp  <= finish_stamp[close_pick*TIME_W+:TIME_W];
    abort_buffer <= finish_buffer[abort_pick*BUF_W+:BUF_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      close_valid <= 1'b0;
      abort_valid <= 1'b0;
    end else begin
      close_valid <= |close_ready;
      abort_valid <= |abort_ready;
    end
  end

endmodule
