// Line framer: frame timing, rate policy, header, scrambler and 16-bit output.
`include "nyk_defs.vh"

module nyk_enc_line #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                                                 clk,
    input  wire                                                 rst,
    // Rate policy
    input  wire                                                 cfg_forced,
    input  wire [                              `NYK_RATE_W-1:0] cfg_forced_rate,
    input  wire [                              `NYK_RATE_W-1:0] peer_request,
    input  wire [                              `NYK_RATE_W-1:0] our_request,
    input  wire                                                 cfg_shaped,
    // Double buffer
    input  wire                                                 send_ready,
    output reg                                                  send_slot,
    output reg                                                  take,
    output reg                                                  take_slot,
    output reg                                                  release_valid,
    output reg                                                  release_slot,
    output reg                                                  info_rd_enable,
    output reg  [$clog2(48*LIFT/((LIFT < 64) ? 64 : LIFT))-1:0] info_rd_addr,
    input  wire [                ((LIFT < 64) ? 64 : LIFT)-1:0] info_rd_data,
    output reg                                                  parity_rd_enable,
    output reg  [                                          4:0] parity_rd_addr,
    input  wire [                                     LIFT-1:0] parity_rd_data,
    // Line
    output wire [                              `NYK_LINE_W-1:0] m_code_data,
    output wire                                                 m_code_valid,
    // Status
    output wire [                              `NYK_RATE_W-1:0] tx_rate,
    output wire [                              `NYK_RATE_W-1:0] tx_next,
    output wire                                                 tx_pending,
    output reg                                                  ev_frame_sent,
    output reg                                                  ev_fill_sent
);

  // GEOMETRY
  localparam WORD_W = (LIFT < 64) ? 64 : LIFT;
  localparam INFO_WORDS = 24 * LIFT / WORD_W;
  localparam INFO_ADDR_W = $clog2(2 * INFO_WORDS);
  localparam PARITY_COLS = `NYK_BASE_COLS - `NYK_INFO_COLS;
  localparam PARITY_ADDR_W = 5;
  localparam BEAT_W = 10;
  localparam COLUMN_BEATS = LIFT / `NYK_LINE_W;
  localparam COLUMN_BEAT_W = $clog2(COLUMN_BEATS);
  localparam WORD_BEATS = WORD_W / `NYK_LINE_W;
  localparam WORD_BEAT_W = $clog2(WORD_BEATS);
  localparam integer INFO_BEATS_INT = `NYK_INFO_COLS * COLUMN_BEATS;
  localparam integer CORE_BEATS_INT = `NYK_HDR_BEATS + `NYK_CORE_COLS * COLUMN_BEATS;
  localparam integer PERIOD_LAST_INT = `NYK_FRAME_BASE - 1;
  localparam integer HEADER_BEATS_INT = `NYK_HDR_BEATS;
  localparam [BEAT_W-1:0] HEADER_BEATS = HEADER_BEATS_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] INFO_BEATS = INFO_BEATS_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] CORE_BEATS = CORE_BEATS_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] PERIOD_LAST_BASE = PERIOD_LAST_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] LINE_LAST_BEAT = 3;  // last line cycle of the previous frame

  // SHAPED GEOMETRY
  localparam HALF_W = `NYK_SHAPE_HALF_W;
  localparam STREAM_BEAT_W = WORD_BEAT_W + 1;  // beats of one store word in a stream
  localparam SIGN_COLUMN_BEAT_W = COLUMN_BEAT_W + 1;
  localparam integer SHAPED_BEATS_INT = `NYK_CORE_COLS * COLUMN_BEATS;
  localparam integer SIGN_INFO_BEATS_INT =
      2 * (`NYK_INFO_COLS - `NYK_SHAPE_INFO_COLS) * COLUMN_BEATS;
  localparam integer AMPLITUDE_WORDS_INT = `NYK_SHAPE_INFO_COLS * LIFT / WORD_W;
  localparam [BEAT_W-1:0] SHAPED_BEATS = SHAPED_BEATS_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] SIGN_INFO_BEATS = SIGN_INFO_BEATS_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] SIGN_AHEAD_BEAT = HEADER_BEATS - 1'b1;
  localparam [INFO_ADDR_W-1:0] AMPLITUDE_WORDS = AMPLITUDE_WORDS_INT[INFO_ADDR_W-1:0];
  localparam [`NYK_LINE_W-1:0] AMPLITUDE_LANES = `NYK_SHAPE_AMPLITUDE_LANES;

  // FILL SEQUENCE
  localparam FILL_W = `NYK_FILL_W;
  localparam FILL_BEAT_W = `NYK_FILL_BEAT_W;
  localparam FILL_ROW_W = `NYK_FILL_ROW_W;

  // FRAME STATE
  reg [BEAT_W-1:0] beat_reg;
  reg frame_fill_reg;
  reg frame_shaped_reg;
  reg frame_slot_reg;
  reg tail_fill_reg;  // previous frame, still on the line
  reg tail_slot_reg;
  reg [`NYK_RATE_W-1:0] frame_current_reg;
  reg [`NYK_RATE_W-1:0] frame_next_reg;
  reg [1:0] frame_countdown_reg;
  reg frame_pending_reg;
  reg [`NYK_RATE_W-1:0] frame_request_reg;
  reg [`NYK_CW_BITS-1:0] control_word_reg;

  // RATE POLICY
  wire [`NYK_RATE_W-1:0] target_rate = cfg_forced ? cfg_forced_rate : peer_request;
  wire change_due = frame_pending_reg && (frame_countdown_reg == 2'd0);
  wire counting = frame_pending_reg && (frame_countdown_reg != 2'd0);
  wire [`NYK_RATE_W-1:0] current_new = change_due ? frame_next_reg : frame_current_reg;
  wire announce = !counting && (target_rate != current_new) && (target_rate <= `NYK_RATE_MAX);

  // FRAME TIMING
  wire [BEAT_W-1:0] period_last = PERIOD_LAST_BASE + {2'b00, frame_current_reg, 4'b0000};
  wire [BEAT_W-1:0] frame_beats = CORE_BEATS + ({6'd0, frame_current_reg} << COLUMN_BEAT_W);
  wire frame_start = (beat_reg == {BEAT_W{1'b0}});
  wire frame_end = (beat_reg == period_last);
  wire line_end = (beat_reg == LINE_LAST_BEAT);
  wire take_data = frame_start && send_ready;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else if (frame_end) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      send_slot           <= 1'b0;
      take                <= 1'b0;
      take_slot           <= 1'b0;
      release_valid       <= 1'b0;
      release_slot        <= 1'b0;
      frame_fill_reg      <= 1'b1;
      frame_shaped_reg    <= 1'b0;
      frame_slot_reg      <= 1'b0;
      tail_fill_reg       <= 1'b1;
      tail_slot_reg       <= 1'b0;
      frame_current_reg   <= `NYK_RATE_RESET;
      frame_next_reg      <= `NYK_RATE_RESET;
      frame_countdown_reg <= 2'd0;
      frame_pending_reg   <= 1'b0;
      frame_request_reg   <= `NYK_RATE_RESET;
      ev_frame_sent       <= 1'b0;
      ev_fill_sent        <= 1'b0;
    end else begin
      take          <= take_data;
      take_slot     <= send_slot;
      // The line runs 4 cycles behind the beat counter. The previous frame's
      // slot is freed in its last line cycle and not at the end of the period.
      release_valid <= line_end && !tail_fill_reg;
      release_slot  <= tail_slot_reg;
      ev_frame_sent <= take_data;
      ev_fill_sent  <= frame_start && !send_ready;
      if (frame_start) begin
        tail_fill_reg     <= frame_fill_reg;
        tail_slot_reg     <= frame_slot_reg;
        frame_fill_reg    <= !send_ready;
        frame_shaped_reg  <= cfg_shaped && send_ready;
        frame_slot_reg    <= send_slot;
        frame_current_reg <= current_new;
        frame_request_reg <= our_request;
        if (take_data) send_slot <= !send_slot;
        if (counting) begin
          frame_countdown_reg <= frame_countdown_reg - 1'b1;
        end else if (announce) begin
          frame_next_reg      <= target_rate;
          frame_countdown_reg <= `NYK_COUNTDOWN_START;
          frame_pending_reg   <= 1'b1;
        end else begin
          frame_next_reg      <= current_new;
          frame_countdown_reg <= 2'd0;
          frame_pending_reg   <= 1'b0;
        end
      end
    end
  end

  // CONTROL WORD
  wire [15:0] payload = {
    2'b00, frame_request_reg, frame_countdown_reg, frame_next_reg, frame_current_reg
  };
  wire [15:0] payload_crc;

  nyk_crc16 control_crc (
      .payload(payload),
      .crc    (payload_crc)
  );

  always @(posedge clk) begin
    control_word_reg <= {payload_crc, payload};
  end

  // BEAT DECODE
  wire [BEAT_W-1:0] code_offset = beat_reg - HEADER_BEATS;
  wire [BEAT_W-1:0] parity_offset = code_offset - INFO_BEATS;
  wire header_beat = (beat_reg < HEADER_BEATS);
  wire info_beat = !header_beat && (code_offset < INFO_BEATS);
  wire parity_beat = !header_beat && !info_beat && (beat_reg < frame_beats);
  wire line_beat = (beat_reg < frame_beats);
  wire [INFO_ADDR_W-1:0] info_word = code_offset[WORD_BEAT_W+:INFO_ADDR_W];
  wire [PARITY_ADDR_W-1:0] parity_column = parity_offset[COLUMN_BEAT_W+:PARITY_ADDR_W];
  wire info_load = info_beat && (code_offset[WORD_BEAT_W-1:0] == 0);
  wire parity_load = parity_beat && (parity_offset[COLUMN_BEAT_W-1:0] == 0);

  // SHAPED BEAT DECODE
  // The sign stream's store word is read one beat ahead of the amplitude
  // word, because the line has one info store port. Its first word is read
  // in the last header beat.
  wire [BEAT_W-1:0] ahead_offset = beat_reg - SIGN_AHEAD_BEAT;
  wire [BEAT_W-1:0] sign_parity_offset = ahead_offset - SIGN_INFO_BEATS;
  wire shaped_beat = frame_shaped_reg && !header_beat && (code_offset < SHAPED_BEATS);
  wire sign_ahead = frame_shaped_reg && (beat_reg >= SIGN_AHEAD_BEAT) &&
      (ahead_offset < SHAPED_BEATS);
  wire amplitude_load = shaped_beat && (code_offset[STREAM_BEAT_W-1:0] == 0);
  wire sign_info_load = sign_ahead && (ahead_offset < SIGN_INFO_BEATS) &&
      (ahead_offset[STREAM_BEAT_W-1:0] == 0);
  wire sign_parity_load = sign_ahead && (ahead_offset >= SIGN_INFO_BEATS) &&
      (ahead_offset[SIGN_COLUMN_BEAT_W-1:0] == 0);
  wire [BEAT_W-1:0] amplitude_position = code_offset >> STREAM_BEAT_W;
  wire [BEAT_W-1:0] sign_position = ahead_offset >> STREAM_BEAT_W;
  wire [INFO_ADDR_W-1:0] amplitude_word = amplitude_position[INFO_ADDR_W-1:0];
  wire [INFO_ADDR_W-1:0] sign_word = AMPLITUDE_WORDS + sign_position[INFO_ADDR_W-1:0];
  wire [PARITY_ADDR_W-1:0] sign_parity_column =
      sign_parity_offset[SIGN_COLUMN_BEAT_W+:PARITY_ADDR_W];
  wire standard_info_load = info_load && !frame_shaped_reg;
  wire standard_parity_load = parity_load && !shaped_beat;

  // Inside the parity region the offset stays below 12 columns, so its upper
  // bits are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  wire unused_offset = &{
      1'b0, parity_offset, sign_parity_offset, amplitude_position, sign_position
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INFO_ADDR_W-1:0] info_base = frame_slot_reg ? INFO_WORDS[INFO_ADDR_W-1:0] :
      {INFO_ADDR_W{1'b0}};
  wire [PARITY_ADDR_W-1:0] parity_base = frame_slot_reg ? PARITY_COLS[PARITY_ADDR_W-1:0] :
      {PARITY_ADDR_W{1'b0}};

  // STAGE B: store reads
  reg b_valid_reg;
  reg b_header_reg;
  reg [2:0] b_index_reg;
  reg b_load_reg;
  reg b_shaped_reg;
  reg b_amplitude_load_reg;
  reg b_sign_load_reg;
  reg b_sign_parity_reg;
  reg b_from_parity_reg;
  reg b_fill_reg;
  reg [FILL_BEAT_W-1:0] b_parity_index_reg;
  reg [FILL_ROW_W-1:0] fill_row_reg;
  wire [FILL_ROW_W-1:0] fill_row;

  nyk_enc_fill_table #(
      .LIFT(LIFT)
  ) fill_table (
      .beat(b_parity_index_reg),
      .row (fill_row)
  );

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg      <= 1'b0;
      info_rd_enable   <= 1'b0;
      parity_rd_enable <= 1'b0;
    end else begin
      b_valid_reg <= line_beat;
      info_rd_enable <= (standard_info_load || amplitude_load || sign_info_load) && !frame_fill_reg;
      parity_rd_enable <= (standard_parity_load || sign_parity_load) && !frame_fill_reg;
    end
  end

  always @(posedge clk) begin
    b_header_reg         <= header_beat;
    b_index_reg          <= beat_reg[2:0];
    b_load_reg           <= standard_info_load || standard_parity_load;
    b_from_parity_reg    <= parity_beat;
    b_fill_reg           <= frame_fill_reg;
    b_shaped_reg         <= shaped_beat;
    b_amplitude_load_reg <= amplitude_load;
    b_sign_load_reg      <= sign_info_load || sign_parity_load;
    b_sign_parity_reg    <= sign_parity_load;
    if (sign_info_load) info_rd_addr <= info_base + sign_word;
    else if (amplitude_load) info_rd_addr <= info_base + amplitude_word;
    else info_rd_addr <= info_base + info_word;
    if (sign_parity_load) parity_rd_addr <= parity_base + sign_parity_column;
    else parity_rd_addr <= parity_base + parity_column;
  end

  // The table index moves only on fill parity beats, so the wide row
  // register needs no enable and holds still in data frames.
  always @(posedge clk) begin
    if (parity_beat && frame_fill_reg) b_parity_index_reg <= parity_offset[FILL_BEAT_W-1:0];
    fill_row_reg <= fill_row;
  end

  // STAGE C: column shift register
  reg                     c_valid_reg;
  reg                     c_header_reg;
  reg [              2:0] c_index_reg;
  reg                     c_load_reg;
  reg                     c_from_parity_reg;
  reg                     c_fill_reg;
  reg                     c_shaped_reg;
  reg                     c_amplitude_load_reg;
  reg                     c_sign_load_reg;
  reg                     c_sign_parity_reg;
  reg [       WORD_W-1:0] column_reg;
  reg [WORD_W+HALF_W-1:0] sign_reg;  // sign stream, one half beat behind its load

  always @(posedge clk) begin
    if (rst) c_valid_reg <= 1'b0;
    else c_valid_reg <= b_valid_reg;
  end

  always @(posedge clk) begin
    c_header_reg         <= b_header_reg;
    c_index_reg          <= b_index_reg;
    c_load_reg           <= b_load_reg;
    c_from_parity_reg    <= b_from_parity_reg;
    c_fill_reg           <= b_fill_reg;
    c_shaped_reg         <= b_shaped_reg;
    c_amplitude_load_reg <= b_amplitude_load_reg;
    c_sign_load_reg      <= b_sign_load_reg;
    c_sign_parity_reg    <= b_sign_parity_reg;
  end

  wire [WORD_W-1:0] parity_word = {{(WORD_W - LIFT) {1'b0}}, parity_rd_data};

  always @(posedge clk) begin
    if (c_valid_reg && c_load_reg) begin
      if (c_from_parity_reg) column_reg <= parity_word;
      else column_reg <= info_rd_data;
    end else if (c_valid_reg && c_amplitude_load_reg) begin
      column_reg <= info_rd_data;
    end else if (c_valid_reg && c_shaped_reg) begin
      column_reg <= column_reg >> HALF_W;
    end else if (c_valid_reg && !c_header_reg) begin
      column_reg <= column_reg >> `NYK_LINE_W;
    end
  end

  // A sign word arrives one beat before its first bits go out. It is placed
  // above the half beat still to be sent, so the shift of the next beat
  // brings it down.
  wire [WORD_W-1:0] sign_word_data = c_sign_parity_reg ? parity_word : info_rd_data;

  always @(posedge clk) begin
    if (c_valid_reg && c_sign_load_reg) begin
      sign_reg <= {sign_word_data, sign_reg[2*HALF_W-1:HALF_W]};
    end else if (c_valid_reg && c_shaped_reg) begin
      sign_reg <= sign_reg >> HALF_W;
    end
  end

  // FILL BITS
  // The state moves only on the information beats of fill frames. A parity
  // beat of a fill frame is read from the state these beats left behind.
  reg     [     FILL_W-1:0] fill_state_reg;
  reg     [`NYK_LINE_W-1:0] fill_bits_reg;
  reg     [     FILL_W-1:0] fill_state_next;
  reg     [`NYK_LINE_W-1:0] fill_info_bits;
  reg     [`NYK_LINE_W-1:0] fill_parity_bits;
  wire                      fill_beat = c_valid_reg && c_fill_reg && !c_header_reg;
  wire                      fill_info = fill_beat && !c_from_parity_reg;
  wire                      fill_parity = fill_beat && c_from_parity_reg;
  integer                   step;

  always @(*) begin
    fill_state_next = fill_state_reg;
    for (step = 0; step < `NYK_LINE_W; step = step + 1) begin
      fill_info_bits[step] = fill_state_next[`NYK_FILL_TAP_FAR] ^
          fill_state_next[`NYK_FILL_TAP_NEAR];
      fill_state_next = {fill_state_next[FILL_W-2:0], fill_info_bits[step]};
    end
    for (step = 0; step < `NYK_LINE_W; step = step + 1) begin
      fill_parity_bits[step] = ^(fill_row_reg[step*FILL_W+:FILL_W] & fill_state_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) fill_state_reg <= `NYK_FILL_SEED;
    else if (fill_info) fill_state_reg <= fill_state_next;
  end

  always @(posedge clk) begin
    if (fill_info) fill_bits_reg <= fill_info_bits;
    else if (fill_parity) fill_bits_reg <= fill_parity_bits;
  end

  // STAGE D: header, scrambling
  reg d_valid_reg;
  reg d_header_reg;
  reg d_fill_reg;
  reg d_shaped_reg;
  reg [2:0] d_index_reg;

  always @(posedge clk) begin
    if (rst) d_valid_reg <= 1'b0;
    else d_valid_reg <= c_valid_reg;
  end

  always @(posedge clk) begin
    d_header_reg <= c_header_reg;
    d_fill_reg   <= c_fill_reg;
    d_shaped_reg <= c_shaped_reg;
    d_index_reg  <= c_index_reg;
  end

  wire [`NYK_ALIGN_BITS-1:0] align_word = frame_fill_reg ? ~`NYK_ALIGN_WORD : `NYK_ALIGN_WORD;
  wire [`NYK_HDR_BITS-1:0] header_bits = {control_word_reg, control_word_reg, align_word};
  wire [`NYK_LINE_W-1:0] header_beat_bits = header_bits[{d_index_reg, 4'b0000}+:`NYK_LINE_W];
  wire [`NYK_LINE_W-1:0] pn_bits;

  nyk_scrambler scrambler (
      .clk    (clk),
      .rst    (rst),
      .load   (d_valid_reg && d_header_reg),
      .advance(d_valid_reg && !d_header_reg),
      .pn_bits(pn_bits)
  );

  // SHAPED BEAT
  // Amplitude bits go out on odd lanes without scrambling, sign bits on even
  // lanes. The scrambler still advances over every lane.
  reg [`NYK_LINE_W-1:0] shaped_bits;
  integer half_lane;

  always @(*) begin
    for (half_lane = 0; half_lane < HALF_W; half_lane = half_lane + 1) begin
      shaped_bits[2*half_lane]   = sign_reg[half_lane];
      shaped_bits[2*half_lane+1] = column_reg[half_lane];
    end
  end

  // OUTPUT
  reg [`NYK_LINE_W-1:0] code_data_reg;
  reg                   code_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      code_valid_reg <= 1'b0;
      code_data_reg  <= {`NYK_LINE_W{1'b0}};
    end else begin
      code_valid_reg <= d_valid_reg;
      if (!d_valid_reg) code_data_reg <= {`NYK_LINE_W{1'b0}};
      else if (d_header_reg) code_data_reg <= header_beat_bits;
      else if (d_fill_reg) code_data_reg <= fill_bits_reg ^ pn_bits;
      else if (d_shaped_reg) code_data_reg <= shaped_bits ^ (pn_bits & ~AMPLITUDE_LANES);
      else code_data_reg <= column_reg[`NYK_LINE_W-1:0] ^ pn_bits;
    end
  end

  assign m_code_data  = code_data_reg;
  assign m_code_valid = code_valid_reg && !rst;

  assign tx_rate      = frame_current_reg;
  assign tx_next      = frame_next_reg;
  assign tx_pending   = frame_pending_reg;

endmodule
