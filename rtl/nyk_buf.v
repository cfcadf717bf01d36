// Four frame buffers with ownership, release timers and port muxes.
`include "nyk_defs.vh"

module nyk_buf #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    // TIMEBASE AND SYNC
    output wire [    `NYK_TIME_W-1:0] time_now,
    input  wire                       fill_start,
    output wire                       fill_grant,
    output wire [  `NYK_BUF_ID_W-1:0] fill_buffer,
    input  wire                       col_valid,
    input  wire [  `NYK_BUF_ID_W-1:0] col_buffer,
    input  wire [     `NYK_COL_W-1:0] col_index,
    input  wire [`NYK_LLR_W*LIFT-1:0] col_llr,
    input  wire [           LIFT-1:0] col_hard,
    input  wire                       close_valid,
    input  wire [  `NYK_BUF_ID_W-1:0] close_buffer,
    input  wire [    `NYK_RATE_W-1:0] close_rate,
    input  wire                       close_fill,
    input  wire [    `NYK_TIME_W-1:0] close_stamp,
    input  wire                       abort_valid,
    input  wire [  `NYK_BUF_ID_W-1:0] abort_buffer,

    // DECODER FRAMES
    output wire [            `NYK_BUFFERS-1:0] decode_active,
    output wire [            `NYK_BUFFERS-1:0] decode_start,
    output wire [`NYK_BUFFERS*`NYK_RATE_W-1:0] decode_rate,
    output wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot,
    output wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_age,
    output wire [            `NYK_BUFFERS-1:0] decode_deadline,
    input  wire                                decode_done,
    input  wire [           `NYK_BUF_ID_W-1:0] decode_done_buffer,
    input  wire                                decode_done_stopped,

    // DECODER POSTERIOR PORTS
    input  wire                                      dec_rd_valid,
    input  wire [                 `NYK_BUF_ID_W-1:0] dec_rd_buffer,
    input  wire [                   `NYK_WORD_W-1:0] dec_rd_word_a,
    input  wire [                   `NYK_WORD_W-1:0] dec_rd_word_b,
    output wire [              `NYK_POST_W*LIFT-1:0] dec_rd_post_a,
    output wire [              `NYK_POST_W*LIFT-1:0] dec_rd_post_b,
    input  wire [                 `NYK_WR_LANES-1:0] dec_wr_valid,
    input  wire [   `NYK_WR_LANES*`NYK_BUF_ID_W-1:0] dec_wr_buffer,
    input  wire [                 `NYK_WR_LANES-1:0] dec_wr_enable_a,
    input  wire [                 `NYK_WR_LANES-1:0] dec_wr_enable_b,
    input  wire [     `NYK_WR_LANES*`NYK_WORD_W-1:0] dec_wr_word_a,
    input  wire [     `NYK_WR_LANES*`NYK_WORD_W-1:0] dec_wr_word_b,
    input  wire [`NYK_WR_LANES*`NYK_POST_W*LIFT-1:0] dec_wr_post_a,
    input  wire [`NYK_WR_LANES*`NYK_POST_W*LIFT-1:0] dec_wr_post_b,

    // CHECK ENGINE
    output wire                        check_start,
    output wire [   `NYK_BUF_ID_W-1:0] check_buffer,
    output wire [     `NYK_RATE_W-1:0] check_rate,
    input  wire                        chk_rd_valid,
    input  wire [     `NYK_WORD_W-1:0] chk_rd_word_a,
    input  wire [     `NYK_WORD_W-1:0] chk_rd_word_b,
    output wire [`NYK_POST_W*LIFT-1:0] chk_rd_post_a,
    output wire [`NYK_POST_W*LIFT-1:0] chk_rd_post_b,
    output wire [            LIFT-1:0] chk_rd_hard_a,
    output wire [            LIFT-1:0] chk_rd_hard_b,
    input  wire                        check_done,
    input  wire [   `NYK_BUF_ID_W-1:0] check_done_buffer,

    // OUTPUT
    output wire                        release_start,
    output wire [   `NYK_BUF_ID_W-1:0] release_buffer,
    output wire [     `NYK_RATE_W-1:0] release_rate,
    output wire                        release_fill,
    input  wire                        out_rd_valid,
    input  wire [      `NYK_COL_W-1:0] out_rd_column,
    output wire [`NYK_POST_W*LIFT-1:0] out_rd_post,

    // EVENTS
    output wire ev_frame_received,
    output wire ev_fill_received,
    output wire ev_frame_dropped,
    output wire ev_frame_stopped
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam TIME_W = `NYK_TIME_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam SLOTS = `NYK_SLOTS;
  localparam SLOT_W = `NYK_SLOT_W;
  localparam WORD_W = `NYK_WORD_W;
  localparam LLR_W = `NYK_LLR_W;
  localparam POST_W = `NYK_POST_W * LIFT;
  localparam LANES = `NYK_WR_LANES;

  // Ownership states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_FREE = 3'd0;
  localparam [STATE_W-1:0] STATE_FILL = 3'd1;
  localparam [STATE_W-1:0] STATE_DECODE = 3'd2;
  localparam [STATE_W-1:0] STATE_WAIT = 3'd3;
  localparam [STATE_W-1:0] STATE_CHECK = 3'd4;
  localparam [STATE_W-1:0] STATE_RELEASE = 3'd5;

  // Timer probes run one cycle ahead, so the pulses leave from registers.
  localparam [TIME_W-1:0] RELEASE_LEAD = (3 * LIFT / 8 - 1) + `NYK_OUT_PIPE;
  localparam [TIME_W-1:0] DEADLINE_PROBE_RESET = `NYK_DEADLINE_LEAD + 1;
  localparam [TIME_W-1:0] CHECK_PROBE_RESET = `NYK_CHECK_LEAD + 1;
  localparam [TIME_W-1:0] RELEASE_PROBE_RESET = RELEASE_LEAD + 1;
  localparam [TIME_W-1:0] LATENCY_BASE = `NYK_LATENCY_BASE;
  localparam [TIME_W-1:0] LATENCY_STEP = `NYK_LATENCY_STEP;
  localparam [TIME_W-1:0] RELEASE_GAP = 200;

  integer b;
  integer lane;

  function [BUFFERS-1:0] buffer_onehot;
    input [ID_W-1:0] id;
    begin
      buffer_onehot = {{(BUFFERS - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

  function [TIME_W-1:0] prefix_add;
    input [TIME_W-1:0] left;
    input [TIME_W-1:0] right;
    reg [TIME_W-1:0] generate_bits;
    reg [TIME_W-1:0] propagate_bits;
    integer span;
    integer bit_index;
    begin
      generate_bits  = left & right;
      propagate_bits = left ^ right;
      for (span = 1; span < TIME_W; span = span * 2) begin
        for (bit_index = TIME_W - 1; bit_index >= span; bit_index = bit_index - 1) begin
          generate_bits[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
      end
      prefix_add = left ^ right ^ {generate_bits[TIME_W-2:0], 1'b0};
    end
  endfunction

  // STATE
  reg [         TIME_W-1:0] time_now_reg;
  reg [         TIME_W-1:0] deadline_probe_reg;
  reg [         TIME_W-1:0] check_probe_reg;
  reg [         TIME_W-1:0] release_probe_reg;
  reg [BUFFERS*STATE_W-1:0] state_reg;
  reg [BUFFERS*STATE_W-1:0] state_next;
  reg [ BUFFERS*RATE_W-1:0] rate_reg;
  reg [        BUFFERS-1:0] fill_reg;
  reg [ BUFFERS*TIME_W-1:0] release_time_reg;
  reg [ BUFFERS*SLOT_W-1:0] slot_reg;
  reg [ BUFFERS*SLOT_W-1:0] age_reg;
  reg [ BUFFERS*SLOT_W-1:0] age_next;
  reg [          SLOTS-1:0] slot_busy_reg;
  reg [          SLOTS-1:0] slot_busy_next;

  // Registered pulses
  reg [        BUFFERS-1:0] decode_start_reg;
  reg [        BUFFERS-1:0] decode_deadline_reg;
  reg                       check_start_reg;
  reg [           ID_W-1:0] check_buffer_reg;
  reg [         RATE_W-1:0] check_rate_reg;
  reg                       release_start_reg;
  reg [           ID_W-1:0] release_buffer_reg;
  reg [         RATE_W-1:0] release_rate_reg;
  reg                       release_fill_reg;
  reg                       ev_frame_received_reg;
  reg                       ev_fill_received_reg;
  reg                       ev_frame_dropped_reg;
  reg                       ev_frame_stopped_reg;

  // Last kept frame
  reg [         TIME_W-1:0] kept_release_reg;
  reg [        BUFFERS-1:0] kept_buffer_reg;  // one-hot, zero once it is freed

  // OWNERSHIP MASKS
  reg [        BUFFERS-1:0] free_mask;
  reg [        BUFFERS-1:0] fill_mask;
  reg [        BUFFERS-1:0] decode_mask;
  reg [        BUFFERS-1:0] wait_mask;
  reg [        BUFFERS-1:0] check_mask;
  reg [        BUFFERS-1:0] release_mask;

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      free_mask[b]    = state_reg[b*STATE_W+:STATE_W] == STATE_FREE;
      fill_mask[b]    = state_reg[b*STATE_W+:STATE_W] == STATE_FILL;
      decode_mask[b]  = state_reg[b*STATE_W+:STATE_W] == STATE_DECODE;
      wait_mask[b]    = state_reg[b*STATE_W+:STATE_W] == STATE_WAIT;
      check_mask[b]   = state_reg[b*STATE_W+:STATE_W] == STATE_CHECK;
      release_mask[b] = state_reg[b*STATE_W+:STATE_W] == STATE_RELEASE;
    end
  end

  // FILL GRANT
  reg  [ID_W-1:0] fill_pick;
  wire            any_free = |free_mask;

  always @(*) begin
    fill_pick = {ID_W{1'b0}};
    for (b = BUFFERS - 1; b >= 0; b = b - 1) begin
      if (free_mask[b]) fill_pick = b[ID_W-1:0];
    end
  end

  assign fill_grant  = fill_start & any_free & ~rst;
  assign fill_buffer = fill_pick;

  // REQUESTS FROM THE OWNERS
  wire [BUFFERS-1:0] grant_hit = {BUFFERS{fill_grant}} & buffer_onehot(fill_pick);
  wire [BUFFERS-1:0] close_hit = {BUFFERS{close_valid}} & buffer_onehot(close_buffer) & fill_mask;
  wire [BUFFERS-1:0] abort_hit = {BUFFERS{abort_valid}} & buffer_onehot(abort_buffer) & fill_mask;
  wire [BUFFERS-1:0] close_keep = close_hit & ~abort_hit;

  // CLOSE AND SPACING GUARD
  // The gap decides the close in its own cycle and drives the state enables,
  // so it is built as a carry-save sum and a prefix carry tree. Written with
  // operators, it was mapped to a ripple chain some 260 ps slower.
  wire [TIME_W-1:0] close_latency = LATENCY_BASE + {{(TIME_W - RATE_W) {1'b0}}, close_rate} * LATENCY_STEP;
  wire [TIME_W-1:0] close_release_time = close_stamp + close_latency;
  wire [TIME_W-1:0] kept_negated = ~kept_release_reg;
  wire [TIME_W-1:0] gap_sum = close_stamp ^ close_latency ^ kept_negated;
  wire [TIME_W-2:0] gap_carry = (close_stamp[TIME_W-2:0] & close_latency[TIME_W-2:0]) |
      (close_stamp[TIME_W-2:0] & kept_negated[TIME_W-2:0]) |
      (close_latency[TIME_W-2:0] & kept_negated[TIME_W-2:0]);
  wire [TIME_W-1:0] close_gap = prefix_add(gap_sum, {gap_carry, 1'b1});
  wire kept_held = |kept_buffer_reg;
  wire close_too_soon = kept_held & (close_gap[TIME_W-1] | (close_gap < RELEASE_GAP));
  wire [BUFFERS-1:0] close_drop = close_keep & {BUFFERS{close_too_soon}};
  wire [BUFFERS-1:0] enter_decode = close_keep & ~close_drop;

  wire [BUFFERS-1:0] done_hit = {BUFFERS{decode_done}} & buffer_onehot(
      decode_done_buffer
  ) & decode_mask;
  wire [BUFFERS-1:0] checked_hit = {BUFFERS{check_done}} & buffer_onehot(
      check_done_buffer
  ) & check_mask;

  // RELEASE TIMERS
  reg [BUFFERS-1:0] deadline_match;
  reg [BUFFERS-1:0] check_match;
  reg [BUFFERS-1:0] release_match;
  reg [BUFFERS-1:0] free_match;

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      deadline_match[b] = release_time_reg[b*TIME_W+:TIME_W] == deadline_probe_reg;
      check_match[b]    = release_time_reg[b*TIME_W+:TIME_W] == check_probe_reg;
      release_match[b]  = release_time_reg[b*TIME_W+:TIME_W] == release_probe_reg;
      free_match[b]     = release_time_reg[b*TIME_W+:TIME_W] == time_now_reg;
    end
  end

  // A frame whose decoder finishes in the cycle before its check slot still
  // makes the slot. A frame still in DECODE at the slot is a broken
  // invariant, which the checker flags.
  wire [BUFFERS-1:0] deadline_fire = deadline_match & decode_mask & ~done_hit;
  wire [BUFFERS-1:0] check_fire = check_match & (wait_mask | done_hit);
  wire [BUFFERS-1:0] release_fire = release_match & (release_mask | checked_hit);
  wire [BUFFERS-1:0] free_fire = free_match & release_mask;

  // NEXT STATE
  always @(*) begin
    state_next = state_reg;
    for (b = 0; b < BUFFERS; b = b + 1) begin
      case (state_reg[b*STATE_W+:STATE_W])
        STATE_FREE: begin
          if (grant_hit[b]) state_next[b*STATE_W+:STATE_W] = STATE_FILL;
        end
        STATE_FILL: begin
          if (abort_hit[b] | close_drop[b]) state_next[b*STATE_W+:STATE_W] = STATE_FREE;
          else if (close_hit[b]) state_next[b*STATE_W+:STATE_W] = STATE_DECODE;
        end
        STATE_DECODE: begin
          if (check_fire[b]) state_next[b*STATE_W+:STATE_W] = STATE_CHECK;
          else if (done_hit[b]) state_next[b*STATE_W+:STATE_W] = STATE_WAIT;
        end
        STATE_WAIT: begin
          if (check_fire[b]) state_next[b*STATE_W+:STATE_W] = STATE_CHECK;
        end
        STATE_CHECK: begin
          if (checked_hit[b]) state_next[b*STATE_W+:STATE_W] = STATE_RELEASE;
        end
        STATE_RELEASE: begin
          if (free_fire[b]) state_next[b*STATE_W+:STATE_W] = STATE_FREE;
        end
        default: state_next[b*STATE_W+:STATE_W] = STATE_FREE;
      endcase
    end
  end

  // DECODE SLOTS
  reg [SLOT_W-1:0] slot_pick;
  reg [SLOT_W-1:0] leave_slot;
  reg [SLOT_W-1:0] leave_age;
  wire entering = |enter_decode;
  wire leaving = |done_hit;

  always @(*) begin
    leave_slot = {SLOT_W{1'b0}};
    leave_age  = {SLOT_W{1'b0}};
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (done_hit[b]) begin
        leave_slot = slot_reg[b*SLOT_W+:SLOT_W];
        leave_age  = age_reg[b*SLOT_W+:SLOT_W];
      end
    end
  end

  always @(*) begin
    slot_pick = {SLOT_W{1'b0}};
    for (b = SLOTS - 1; b >= 0; b = b - 1) begin
      if (!slot_busy_reg[b]) slot_pick = b[SLOT_W-1:0];
    end
  end

  always @(*) begin
    slot_busy_next = slot_busy_reg;
    if (leaving) slot_busy_next[leave_slot] = 1'b0;
    if (entering) slot_busy_next[slot_pick] = 1'b1;
  end

  // DEADLINE RANK
  // Frames close in stamp order and deadlines follow stamps, so a closing
  // frame always ranks behind every frame still in DECODE.
  wire [BUFFERS-1:0] decode_stay = decode_mask & ~done_hit;
  reg  [ SLOT_W-1:0] stay_count;

  always @(*) begin
    stay_count = {SLOT_W{1'b0}};
    for (b = 0; b < BUFFERS; b = b + 1) begin
      stay_count = stay_count + {{(SLOT_W - 1) {1'b0}}, decode_stay[b]};
    end
  end

  always @(*) begin
    age_next = age_reg;
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (enter_decode[b]) age_next[b*SLOT_W+:SLOT_W] = stay_count;
      else if (leaving && decode_stay[b] && age_reg[b*SLOT_W+:SLOT_W] > leave_age)
        age_next[b*SLOT_W+:SLOT_W] = age_reg[b*SLOT_W+:SLOT_W] - 1'b1;
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      time_now_reg       <= {TIME_W{1'b0}};
      deadline_probe_reg <= DEADLINE_PROBE_RESET;
      check_probe_reg    <= CHECK_PROBE_RESET;
      release_probe_reg  <= RELEASE_PROBE_RESET;
      state_reg          <= {BUFFERS{STATE_FREE}};
      rate_reg           <= {(BUFFERS * RATE_W) {1'b0}};
      fill_reg           <= {BUFFERS{1'b0}};
      release_time_reg   <= {(BUFFERS * TIME_W) {1'b0}};
      slot_reg           <= {(BUFFERS * SLOT_W) {1'b0}};
      age_reg            <= {(BUFFERS * SLOT_W) {1'b0}};
      slot_busy_reg      <= {SLOTS{1'b0}};
      kept_release_reg   <= {TIME_W{1'b0}};
      kept_buffer_reg    <= {BUFFERS{1'b0}};
    end else begin
      time_now_reg       <= time_now_reg + 1'b1;
      deadline_probe_reg <= deadline_probe_reg + 1'b1;
      check_probe_reg    <= check_probe_reg + 1'b1;
      release_probe_reg  <= release_probe_reg + 1'b1;
      state_reg          <= state_next;
      age_reg            <= age_next;
      slot_busy_reg      <= slot_busy_next;
      if (entering) begin
        kept_release_reg <= close_release_time;
        kept_buffer_reg  <= enter_decode;
      end else begin
        kept_buffer_reg <= kept_buffer_reg & ~free_fire;
      end
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (enter_decode[b]) begin
          rate_reg[b*RATE_W+:RATE_W]         <= close_rate;
          fill_reg[b]                        <= close_fill;
          release_time_reg[b*TIME_W+:TIME_W] <= close_release_time;
          slot_reg[b*SLOT_W+:SLOT_W]         <= slot_pick;
        end
      end
    end
  end

  // FRAME AT EACH SLOT
  reg [  ID_W-1:0] check_pick_buffer;
  reg [RATE_W-1:0] check_pick_rate;
  reg [  ID_W-1:0] release_pick_buffer;
  reg [RATE_W-1:0] release_pick_rate;
  reg              release_pick_fill;

  always @(*) begin
    check_pick_buffer   = {ID_W{1'b0}};
    check_pick_rate     = {RATE_W{1'b0}};
    release_pick_buffer = {ID_W{1'b0}};
    release_pick_rate   = {RATE_W{1'b0}};
    release_pick_fill   = 1'b0;
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (check_fire[b]) begin
        check_pick_buffer = b[ID_W-1:0];
        check_pick_rate   = rate_reg[b*RATE_W+:RATE_W];
      end
      if (release_fire[b]) begin
        release_pick_buffer = b[ID_W-1:0];
        release_pick_rate   = rate_reg[b*RATE_W+:RATE_W];
        release_pick_fill   = fill_reg[b];
      end
    end
  end

  // DROP EVENTS
  // The counter takes one event a cycle, so a dropped close is reported one
  // cycle later than a start that found no FREE buffer. The two never meet,
  // because the dropped buffer is FREE in the cycle after the close and the
  // next start is granted.
  wire start_drop = fill_start & ~any_free;
  reg  close_drop_last_reg;

  // PULSES TO THE OTHER UNITS
  always @(posedge clk) begin
    if (rst) begin
      decode_start_reg      <= {BUFFERS{1'b0}};
      decode_deadline_reg   <= {BUFFERS{1'b0}};
      check_start_reg       <= 1'b0;
      check_buffer_reg      <= {ID_W{1'b0}};
      check_rate_reg        <= {RATE_W{1'b0}};
      release_start_reg     <= 1'b0;
      release_buffer_reg    <= {ID_W{1'b0}};
      release_rate_reg      <= {RATE_W{1'b0}};
      release_fill_reg      <= 1'b0;
      ev_frame_received_reg <= 1'b0;
      ev_fill_received_reg  <= 1'b0;
      ev_frame_dropped_reg  <= 1'b0;
      ev_frame_stopped_reg  <= 1'b0;
      close_drop_last_reg   <= 1'b0;
    end else begin
      decode_start_reg      <= enter_decode;
      decode_deadline_reg   <= deadline_fire;
      check_start_reg       <= |check_fire;
      ev_frame_received_reg <= entering;
      ev_fill_received_reg  <= entering & close_fill;
      close_drop_last_reg   <= |close_drop;
      ev_frame_dropped_reg  <= start_drop | close_drop_last_reg;
      ev_frame_stopped_reg  <= leaving & decode_done_stopped;
      release_start_reg     <= |release_fire;
      if (|check_fire) begin
        check_buffer_reg <= check_pick_buffer;
        check_rate_reg   <= check_pick_rate;
      end
      if (|release_fire) begin
        release_buffer_reg <= release_pick_buffer;
        release_rate_reg   <= release_pick_rate;
        release_fill_reg   <= release_pick_fill;
      end
    end
  end

  assign time_now          = time_now_reg;
  assign decode_active     = decode_mask;
  assign decode_start      = decode_start_reg;
  assign decode_rate       = rate_reg;
  assign decode_slot       = slot_reg;
  assign decode_age        = age_reg;
  assign decode_deadline   = decode_deadline_reg;
  assign check_start       = check_start_reg;
  assign check_buffer      = check_buffer_reg;
  assign check_rate        = check_rate_reg;
  assign release_start     = release_start_reg;
  assign release_buffer    = release_buffer_reg;
  assign release_rate      = release_rate_reg;
  assign release_fill      = release_fill_reg;
  assign ev_frame_received = ev_frame_received_reg;
  assign ev_fill_received  = ev_fill_received_reg;
  assign ev_frame_dropped  = ev_frame_dropped_reg;
  assign ev_frame_stopped  = ev_frame_stopped_reg;

  // COLUMN MAP
  wire                    sync_bank;
  wire [      WORD_W-1:0] sync_word;
  wire                    out_bank;
  wire [      WORD_W-1:0] out_word;

  // Only the column lookup of the table is used here, so the row and pair
  // lookups end in unused nets.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)wire [ `NYK_PAIR_W-1:0] sync_table_row_pairs;
  (* unused *)wire [ `NYK_EDGE_W-1:0] sync_table_row_degree;
  (* unused *)wire                    sync_table_pair_used_a;
  (* unused *)wire                    sync_table_pair_used_b;
  (* unused *)wire [  `NYK_COL_W-1:0] sync_table_pair_column_a;
  (* unused *)wire [  `NYK_COL_W-1:0] sync_table_pair_column_b;
  (* unused *)wire [ `NYK_WORD_W-1:0] sync_table_pair_word_a;
  (* unused *)wire [ `NYK_WORD_W-1:0] sync_table_pair_word_b;
  (* unused *)wire [`NYK_SHIFT_W-1:0] sync_table_pair_shift_a;
  (* unused *)wire [`NYK_SHIFT_W-1:0] sync_table_pair_shift_b;
  (* unused *)wire [ `NYK_PAIR_W-1:0] sync_table_write_pair;
  (* unused *)wire [ `NYK_PAIR_W-1:0] out_table_row_pairs;
  (* unused *)wire [ `NYK_EDGE_W-1:0] out_table_row_degree;
  (* unused *)wire                    out_table_pair_used_a;
  (* unused *)wire                    out_table_pair_used_b;
  (* unused *)wire [  `NYK_COL_W-1:0] out_table_pair_column_a;
  (* unused *)wire [  `NYK_COL_W-1:0] out_table_pair_column_b;
  (* unused *)wire [ `NYK_WORD_W-1:0] out_table_pair_word_a;
  (* unused *)wire [ `NYK_WORD_W-1:0] out_table_pair_word_b;
  (* unused *)wire [`NYK_SHIFT_W-1:0] out_table_pair_shift_a;
  (* unused *)wire [`NYK_SHIFT_W-1:0] out_table_pair_shift_b;
  (* unused *)wire [ `NYK_PAIR_W-1:0] out_table_write_pair;
  /* verilator lint_on UNUSEDSIGNAL */

  nyk_code_table #(
      .LIFT(LIFT)
  ) u_sync_table (
      .row({`NYK_ROW_W{1'b0}}),
      .pair({`NYK_PAIR_W{1'b0}}),
      .write_position({`NYK_PAIR_W{1'b0}}),
      .column(col_index),
      .row_pairs(sync_table_row_pairs),
      .row_degree(sync_table_row_degree),
      .pair_used_a(sync_table_pair_used_a),
      .pair_used_b(sync_table_pair_used_b),
      .pair_column_a(sync_table_pair_column_a),
      .pair_column_b(sync_table_pair_column_b),
      .pair_word_a(sync_table_pair_word_a),
      .pair_word_b(sync_table_pair_word_b),
      .pair_shift_a(sync_table_pair_shift_a),
      .pair_shift_b(sync_table_pair_shift_b),
      .write_pair(sync_table_write_pair),
      .column_bank(sync_bank),
      .column_word(sync_word)
  );

  nyk_code_table #(
      .LIFT(LIFT)
  ) u_out_table (
      .row({`NYK_ROW_W{1'b0}}),
      .pair({`NYK_PAIR_W{1'b0}}),
      .write_position({`NYK_PAIR_W{1'b0}}),
      .column(out_rd_column),
      .row_pairs(out_table_row_pairs),
      .row_degree(out_table_row_degree),
      .pair_used_a(out_table_pair_used_a),
      .pair_used_b(out_table_pair_used_b),
      .pair_column_a(out_table_pair_column_a),
      .pair_column_b(out_table_pair_column_b),
      .pair_word_a(out_table_pair_word_a),
      .pair_word_b(out_table_pair_word_b),
      .pair_shift_a(out_table_pair_shift_a),
      .pair_shift_b(out_table_pair_shift_b),
      .write_pair(out_table_write_pair),
      .column_bank(out_bank),
      .column_word(out_word)
  );

  // SYNC COLUMN FORMAT
  reg     [POST_W-1:0] sync_post;
  wire    [  LIFT-1:0] sync_hard = col_hard;  // channel decisions without the prior
  integer              lane_index;

  always @(*) begin
    for (lane_index = 0; lane_index < LIFT; lane_index = lane_index + 1) begin
      sync_post[lane_index*`NYK_POST_W+:`NYK_POST_W] = {
        {(`NYK_POST_W - LLR_W) {col_llr[lane_index*LLR_W+LLR_W-1]}},
        col_llr[lane_index*LLR_W+:LLR_W]
      };
    end
  end

  // PORT SELECTS
  wire [BUFFERS-1:0] sync_write = {BUFFERS{col_valid & ~rst}} & buffer_onehot(
      col_buffer
  ) & fill_mask;
  wire [BUFFERS-1:0] dec_read = {BUFFERS{dec_rd_valid}} & buffer_onehot(
      dec_rd_buffer
  ) & decode_mask;
  wire [BUFFERS-1:0] chk_read = {BUFFERS{chk_rd_valid}} & check_mask;
  wire [BUFFERS-1:0] out_read = {BUFFERS{out_rd_valid}} & release_mask;

  // DECODER WRITE CONTROL
  // The decoder lanes give their write control one cycle ahead of the data.
  // It is registered here, so that the write muxes of the posterior words are
  // steered from flops of this unit and not from across the border.
  reg [BUFFERS*LANES-1:0] lane_write_a_next;
  reg [BUFFERS*LANES-1:0] lane_write_b_next;
  reg [BUFFERS*LANES-1:0] lane_write_a_reg;
  reg [BUFFERS*LANES-1:0] lane_write_b_reg;
  reg [LANES*WORD_W-1:0] lane_word_a_reg;
  reg [LANES*WORD_W-1:0] lane_word_b_reg;
  wire [BUFFERS*LANES-1:0] lane_write_a = lane_write_a_reg & {(BUFFERS * LANES) {~rst}};
  wire [BUFFERS*LANES-1:0] lane_write_b = lane_write_b_reg & {(BUFFERS * LANES) {~rst}};

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_write_a_next[b*LANES+lane] = dec_wr_valid[lane] & dec_wr_enable_a[lane] &
            decode_mask[b] & (dec_wr_buffer[lane*ID_W+:ID_W] == b[ID_W-1:0]);
        lane_write_b_next[b*LANES+lane] = dec_wr_valid[lane] & dec_wr_enable_b[lane] &
            decode_mask[b] & (dec_wr_buffer[lane*ID_W+:ID_W] == b[ID_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lane_write_a_reg <= {(BUFFERS * LANES) {1'b0}};
      lane_write_b_reg <= {(BUFFERS * LANES) {1'b0}};
    end else begin
      lane_write_a_reg <= lane_write_a_next;
      lane_write_b_reg <= lane_write_b_next;
    end
    lane_word_a_reg <= dec_wr_word_a;
    lane_word_b_reg <= dec_wr_word_b;
  end

  // FRAME STORES
  wire [BUFFERS*POST_W-1:0] bank_post_a;
  wire [BUFFERS*POST_W-1:0] bank_post_b;
  wire [  BUFFERS*LIFT-1:0] bank_hard_a;
  wire [  BUFFERS*LIFT-1:0] bank_hard_b;

  genvar g;
  generate
    for (g = 0; g < BUFFERS; g = g + 1) begin : g_frame
      wire read_a = dec_read[g] | chk_read[g] | (out_read[g] & ~out_bank);
      wire read_b = dec_read[g] | chk_read[g] | (out_read[g] & out_bank);
      wire [WORD_W-1:0] read_word_a =
          dec_read[g] ? dec_rd_word_a : chk_read[g] ? chk_rd_word_a : out_word;
      wire [WORD_W-1:0] read_word_b =
          dec_read[g] ? dec_rd_word_b : chk_read[g] ? chk_rd_word_b : out_word;

      nyk_buf_frame #(
          .LIFT (LIFT),
          .LANES(LANES)
      ) u_frame (
          .clk         (clk),
          .sync_write  (sync_write[g]),
          .sync_bank   (sync_bank),
          .sync_word   (sync_word),
          .sync_post   (sync_post),
          .sync_hard   (sync_hard),
          .lane_write_a(lane_write_a[g*LANES+:LANES]),
          .lane_write_b(lane_write_b[g*LANES+:LANES]),
          .lane_word_a (lane_word_a_reg),
          .lane_word_b (lane_word_b_reg),
          .lane_post_a (dec_wr_post_a),
          .lane_post_b (dec_wr_post_b),
          .read_a      (read_a),
          .read_b      (read_b),
          .read_hard   (chk_read[g]),
          .read_word_a (read_word_a),
          .read_word_b (read_word_b),
          .post_a      (bank_post_a[g*POST_W+:POST_W]),
          .post_b      (bank_post_b[g*POST_W+:POST_W]),
          .hard_a      (bank_hard_a[g*LIFT+:LIFT]),
          .hard_b      (bank_hard_b[g*LIFT+:LIFT])
      );
    end
  endgenerate

  // READ DATA
  nyk_buf_read #(
      .LIFT(LIFT)
  ) u_read (
      .clk          (clk),
      .rst          (rst),
      .dec_read     (dec_read),
      .chk_read     (chk_read),
      .out_read_a   (out_read & {BUFFERS{~out_bank}}),
      .out_read_b   (out_read & {BUFFERS{out_bank}}),
      .bank_post_a  (bank_post_a),
      .bank_post_b  (bank_post_b),
      .bank_hard_a  (bank_hard_a),
      .bank_hard_b  (bank_hard_b),
      .dec_rd_post_a(dec_rd_post_a),
      .dec_rd_post_b(dec_rd_post_b),
      .chk_rd_post_a(chk_rd_post_a),
      .chk_rd_post_b(chk_rd_post_b),
      .chk_rd_hard_a(chk_rd_hard_a),
      .chk_rd_hard_b(chk_rd_hard_b),
      .out_rd_post  (out_rd_post)
  );

endmodule
