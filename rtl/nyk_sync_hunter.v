// Alignment-word and control-word search at the sixteen lane offsets.
`include "nyk_defs.vh"

module nyk_sync_hunter #(
    parameter SEQ_W = 12
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             beat_valid,
    input  wire [       `NYK_LLR_BUS_W-1:0] beat_llr,            // saturated, never -16
    input  wire [                SEQ_W-1:0] beat_seq,
    input  wire [`NYK_HUNT_THRESHOLD_W-1:0] cfg_hunt_threshold,
    input  wire [        `NYK_OFFSET_W-1:0] lock_offset,
    output reg                              result_valid,
    output reg  [                SEQ_W-1:0] result_seq,          // beat holding the window start
    output reg                              lock_good,
    output reg                              lock_fill,
    output reg                              lock_cw_valid,
    output reg  [     `NYK_CW_FIELDS_W-1:0] lock_cw,
    output reg                              first_valid,         // lowest candidate of the beat
    output reg  [        `NYK_OFFSET_W-1:0] first_offset,
    output reg  [     `NYK_CW_FIELDS_W-1:0] first_cw,
    output reg                              after_valid,         // lowest candidate above lock_offset
    output reg  [        `NYK_OFFSET_W-1:0] after_offset,
    output reg  [     `NYK_CW_FIELDS_W-1:0] after_cw
);

  localparam LANES = `NYK_LINE_W;
  localparam LLR_W = `NYK_LLR_W;
  localparam OFFSETS = LANES;
  localparam FIELDS_W = `NYK_CW_FIELDS_W;
  localparam OFFSET_W = `NYK_OFFSET_W;
  localparam THRESHOLD_W = `NYK_HUNT_THRESHOLD_W;
  localparam CRC_W = `NYK_CW_BITS / 2;
  localparam COPIES = 3;
  localparam GROUPS = 8;
  localparam GROUP_BITS = `NYK_ALIGN_BITS / GROUPS;
  localparam GROUP_W = 4;
  localparam DIST_W = 7;
  localparam HISTORY_BEATS = 9;
  localparam HARD_W = HISTORY_BEATS * LANES;
  localparam SUM_W = 3 * LANES;
  localparam FILL_W = 4;
  localparam [SEQ_W-1:0] HISTORY_BACK = 8;  // window start behind the newest beat
  localparam [FILL_W-1:0] FILL_FULL = 8;

  // HARD DECISIONS
  reg [LANES-1:0] beat_hard;
  reg [LANES-1:0] beat_sum_hard;
  reg [LLR_W-1:0] llr_now;
  reg [LLR_W-1:0] llr_old;
  reg [LLR_W:0] llr_sum;
  reg [`NYK_LLR_BUS_W-1:0] llr_prev1_reg;
  reg [`NYK_LLR_BUS_W-1:0] llr_prev2_reg;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      llr_now = beat_llr[lane*LLR_W+:LLR_W];
      llr_old = llr_prev2_reg[lane*LLR_W+:LLR_W];
      llr_sum = {llr_now[LLR_W-1], llr_now} + {llr_old[LLR_W-1], llr_old};
      beat_hard[lane] = llr_now[LLR_W-1] | (llr_now == {LLR_W{1'b0}});
      beat_sum_hard[lane] = llr_sum[LLR_W] | (llr_sum == {(LLR_W + 1) {1'b0}});
    end
  end

  // HISTORY
  // The history holds nine beats. Results start once it has been filled
  // after reset, so that no window reaches back before the first beat.
  reg [HARD_W-1:0] hard_reg;
  reg [SUM_W-1:0] sum_reg;
  reg history_valid_reg;
  reg [SEQ_W-1:0] history_seq_reg;
  reg [FILL_W-1:0] fill_count_reg;

  always @(posedge clk) begin
    if (beat_valid) begin
      hard_reg <= {beat_hard, hard_reg[HARD_W-1:LANES]};
      sum_reg <= {beat_sum_hard, sum_reg[SUM_W-1:LANES]};
      llr_prev1_reg <= beat_llr;
      llr_prev2_reg <= llr_prev1_reg;
      history_seq_reg <= beat_seq - HISTORY_BACK;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fill_count_reg <= {FILL_W{1'b0}};
      history_valid_reg <= 1'b0;
    end else begin
      history_valid_reg <= beat_valid && (fill_count_reg == FILL_FULL);
      if (beat_valid && (fill_count_reg != FILL_FULL)) fill_count_reg <= fill_count_reg + 1'b1;
    end
  end

  // STAGE 1 GROUP COUNTS AND CONTROL WORDS
  reg [OFFSETS*GROUPS*GROUP_W-1:0] s1_count_reg;
  reg s1_valid_reg;

  wire [OFFSETS*GROUPS*GROUP_W-1:0] s1_count;
  wire [OFFSETS-1:0] s1_cw_valid;
  wire [OFFSETS*FIELDS_W-1:0] s1_cw;

  genvar offset;
  genvar group;
  genvar copy;
  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_offset
      wire [`NYK_ALIGN_BITS-1:0] window = hard_reg[offset+:`NYK_ALIGN_BITS] ^ `NYK_ALIGN_WORD;
      wire [`NYK_CW_BITS-1:0] words[0:COPIES-1];
      wire [COPIES-1:0] word_ok;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [GROUP_BITS-1:0] bits = window[group*GROUP_BITS+:GROUP_BITS];
        reg [GROUP_W-1:0] count;
        integer bit_index;

        always @(*) begin
          count = {GROUP_W{1'b0}};
          for (bit_index = 0; bit_index < GROUP_BITS; bit_index = bit_index + 1) begin
            count = count + {{(GROUP_W - 1) {1'b0}}, bits[bit_index]};
          end
        end

        assign s1_count[(offset*GROUPS+group)*GROUP_W+:GROUP_W] = count;
      end

      // Soft sum first, then the first copy, then the second
      assign words[0] = sum_reg[offset+:`NYK_CW_BITS];
      assign words[1] = hard_reg[`NYK_CW1_LSB+offset+:`NYK_CW_BITS];
      assign words[2] = hard_reg[`NYK_CW2_LSB+offset+:`NYK_CW_BITS];

      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        wire [CRC_W-1:0] crc;
        wire [`NYK_CW_BITS-1:0] word = words[copy];

        nyk_crc16 u_crc (
            .payload(word[`NYK_CW_PAYLOAD]),
            .crc    (crc)
        );

        assign word_ok[copy] = (crc == word[`NYK_CW_CRC]) &&
            (word[`NYK_CW_CURRENT] <= `NYK_RATE_MAX) && (word[`NYK_CW_NEXT] <= `NYK_RATE_MAX) &&
            (word[`NYK_CW_REQUEST] <= `NYK_RATE_MAX);
      end

      assign s1_cw_valid[offset] = |word_ok;
      assign s1_cw[offset*FIELDS_W+:FIELDS_W] =
          word_ok[0] ? words[0][FIELDS_W-1:0] :
          word_ok[1] ? words[1][FIELDS_W-1:0] : words[2][FIELDS_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    s1_count_reg <= s1_count;
  end

  // CONTROL WORD RING
  // The control words, their flags and the window's beat wait three cycles
  // for the distances. They are kept in a ring written in place and read at
  // the write pointer, which holds the word written three cycles before.
  localparam CW_SLOTS = 3;
  localparam CW_ENTRY_W = SEQ_W + OFFSETS + OFFSETS * FIELDS_W;
  reg [CW_SLOTS-1:0] cw_pointer_reg;  // one-hot
  reg [CW_ENTRY_W-1:0] cw_ring_reg[0:CW_SLOTS-1];
  reg [CW_ENTRY_W-1:0] cw_entry;
  integer slot;

  always @(*) begin
    cw_entry = {CW_ENTRY_W{1'b0}};
    for (slot = 0; slot < CW_SLOTS; slot = slot + 1) begin
      cw_entry = cw_entry | ({CW_ENTRY_W{cw_pointer_reg[slot]}} & cw_ring_reg[slot]);
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < CW_SLOTS; slot = slot + 1) begin
      if (cw_pointer_reg[slot]) cw_ring_reg[slot] <= {history_seq_reg, s1_cw_valid, s1_cw};
    end
  end

  always @(posedge clk) begin
    if (rst) cw_pointer_reg <= {{(CW_SLOTS - 1) {1'b0}}, 1'b1};
    else cw_pointer_reg <= {cw_pointer_reg[CW_SLOTS-2:0], cw_pointer_reg[CW_SLOTS-1]};
  end

  wire [SEQ_W-1:0] s3_seq = cw_entry[CW_ENTRY_W-1-:SEQ_W];
  wire [OFFSETS-1:0] s3_cw_valid = cw_entry[OFFSETS*FIELDS_W+:OFFSETS];
  wire [FIELDS_W-1:0] s3_cw[0:OFFSETS-1];

  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_cw
      assign s3_cw[offset] = cw_entry[offset*FIELDS_W+:FIELDS_W];
    end
  endgenerate

  // STAGE 2 DISTANCES
  reg [OFFSETS*DIST_W-1:0] s2_distance_reg;
  reg s2_valid_reg;
  reg [OFFSETS*DIST_W-1:0] s2_distance;
  integer index;
  integer part;

  always @(*) begin
    for (index = 0; index < OFFSETS; index = index + 1) begin
      s2_distance[index*DIST_W+:DIST_W] = {DIST_W{1'b0}};
      for (part = 0; part < GROUPS; part = part + 1) begin
        s2_distance[index*DIST_W+:DIST_W] = s2_distance[index*DIST_W+:DIST_W] +
            {{(DIST_W - GROUP_W) {1'b0}}, s1_count_reg[(index*GROUPS+part)*GROUP_W+:GROUP_W]};
      end
    end
  end

  always @(posedge clk) begin
    s2_distance_reg <= s2_distance;
  end

  // STAGE 3 GOOD HEADERS AND CANDIDATES
  reg [OFFSETS-1:0] s3_good_reg;
  reg [OFFSETS-1:0] s3_fill_reg;
  reg s3_valid_reg;
  reg [OFFSETS-1:0] s3_good;
  reg [OFFSETS-1:0] s3_fill;
  reg [DIST_W-1:0] distance;
  wire [DIST_W-1:0] data_limit = {{(DIST_W - THRESHOLD_W) {1'b0}}, cfg_hunt_threshold};
  wire [DIST_W-1:0] fill_limit = `NYK_ALIGN_BITS - data_limit;

  always @(*) begin
    for (index = 0; index < OFFSETS; index = index + 1) begin
      distance = s2_distance_reg[index*DIST_W+:DIST_W];
      s3_good[index] = (distance <= data_limit) || (distance >= fill_limit);
      s3_fill[index] = distance > (`NYK_ALIGN_BITS / 2);
    end
  end

  always @(posedge clk) begin
    s3_good_reg <= s3_good;
    s3_fill_reg <= s3_fill;
  end

  // STAGE 4 SELECTION
  wire [OFFSETS-1:0] candidates = s3_good_reg & s3_cw_valid;
  wire [OFFSETS-1:0] above_lock = ~({OFFSETS{1'b1}} >> ~lock_offset);
  wire [OFFSETS-1:0] candidates_after = candidates & above_lock;
  reg first_found;
  reg [OFFSET_W-1:0] first_index;
  reg after_found;
  reg [OFFSET_W-1:0] after_index;

  always @(*) begin
    first_found = 1'b0;
    first_index = {OFFSET_W{1'b0}};
    after_found = 1'b0;
    after_index = {OFFSET_W{1'b0}};
    for (index = OFFSETS - 1; index >= 0; index = index - 1) begin
      if (candidates[index]) begin
        first_found = 1'b1;
        first_index = index[OFFSET_W-1:0];
      end
      if (candidates_after[index]) begin
        after_found = 1'b1;
        after_index = index[OFFSET_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    result_seq <= s3_seq;
    lock_good <= s3_good_reg[lock_offset];
    lock_fill <= s3_fill_reg[lock_offset];
    lock_cw_valid <= s3_cw_valid[lock_offset];
    lock_cw <= s3_cw[lock_offset];
    first_valid <= first_found;
    first_offset <= first_index;
    first_cw <= s3_cw[first_index];
    after_valid <= after_found;
    after_offset <= after_index;
    after_cw <= s3_cw[after_index];
  end

  // STAGE VALIDS
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      s1_valid_reg <= history_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      result_valid <= s3_valid_reg;
    end
  end

endmodule
