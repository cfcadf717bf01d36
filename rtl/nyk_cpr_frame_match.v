// Hard decisions, header history and pattern distances at both slot offsets.
`include "nyk_defs.vh"

module nyk_cpr_frame_match (
    input  wire                              clk,
    input  wire                              rst,
    input  wire [       `NYK_CPR_BEAT_W-1:0] rot_data,
    input  wire                              rot_valid,
    input  wire [      `NYK_CPR_LEVEL_W-1:0] level,
    output reg  [2*`NYK_CPR_WORD_SOFT_W-1:0] word_soft,       // cycle 1, offset o at 512o
    output wire [     4*`NYK_CPR_QUAD_W-1:0] word_turns,      // cycle 4, (offset, polarization)
    output reg                               beat_valid,      // cycle 6 from here on
    output reg  [                       1:0] position_ready,
    output reg  [                      11:0] distance,        // 3 bits per (offset, polarization)
    output reg  [     4*`NYK_CPR_QUAD_W-1:0] turns,
    output reg  [                       3:0] fill,
    output reg  [      2*`NYK_CPR_AGE_W-1:0] position_age
);

  localparam SLOTS = `NYK_CPR_SLOTS;
  localparam SYM_W = `NYK_CPR_SYM_W;
  localparam SLOT_W = `NYK_CPR_SLOT_W;
  localparam SOFT_W = `NYK_CPR_SOFT_VALUE_W;
  localparam SYMBOL_SOFT_W = 4 * SOFT_W;  // sI, aI, sQ, aQ
  localparam BEAT_SOFT_W = SLOTS * SYMBOL_SOFT_W;
  localparam BEAT_HARD_W = SLOTS * 4;
  localparam HISTORY = `NYK_CPR_HISTORY_BEATS;
  localparam SOFT_BEATS = 5;  // newest beats, those that can hold control-word symbols
  localparam WORD_SOFT_W = `NYK_CPR_WORD_SOFT_W;
  localparam WORD_SYMBOLS = 16;
  localparam LEVEL_W = `NYK_CPR_LEVEL_W;
  localparam AGE_W = `NYK_CPR_AGE_W;
  localparam [AGE_W-1:0] AGE_MAX = `NYK_CPR_AGE_MAX;
  localparam [AGE_W:0] AGE_LEAD = 6;  // from the history stage to the decision pulse
  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam BITS = `NYK_CPR_PATTERN_BITS;
  localparam [63:0] ALIGN = `NYK_ALIGN_WORD;
  localparam PART_W = 4;  // ones in one byte
  localparam PARTS = BITS / 8;
  localparam COUNT_W = 6;
  localparam DIST_W = 3;
  localparam [COUNT_W-1:0] NEAR_MAX = `NYK_CPR_THRESHOLD_MAX;
  localparam [COUNT_W-1:0] FAR_MIN = BITS - `NYK_CPR_THRESHOLD_MAX;
  localparam [DIST_W-1:0] DIST_NONE = {DIST_W{1'b1}};

  integer slot;
  integer entry;
  integer index;

  // Pattern of a polarization: its half of the alignment word, every symbol
  // given the quarter turn (sI, aI, sQ, aQ) -> (not sQ, aQ, sI, aI) a number of times
  function [BITS-1:0] pattern;
    input polarization;
    input [1:0] quarter_turns;
    reg [3:0] nibble;
    reg [BITS-1:0] bits;
    integer symbol;
    integer turn;
    begin
      bits = {BITS{1'b0}};
      for (symbol = 0; symbol < BITS / 4; symbol = symbol + 1) begin
        nibble = ALIGN[8*symbol+4*polarization+:4];
        for (turn = 0; turn < 3; turn = turn + 1) begin
          if (turn < quarter_turns) nibble = {nibble[1], nibble[0], nibble[3], ~nibble[2]};
        end
        bits[4*symbol+:4] = nibble;
      end
      pattern = bits;
    end
  endfunction

  // 2A - |x|, with -128 read as 128
  function [SOFT_W-1:0] amplitude_soft;
    input [SYM_W-1:0] value;
    input [LEVEL_W-1:0] amplitude;
    reg [SYM_W-1:0] magnitude;
    begin
      magnitude = value[SYM_W-1] ? (~value + 1'b1) : value;
      amplitude_soft = {1'b0, amplitude, 1'b0} - magnitude;
    end
  endfunction

  function [BEAT_HARD_W-1:0] hard_decisions;
    input [BEAT_SOFT_W-1:0] values;
    reg [BEAT_HARD_W-1:0] decisions;
    integer bit_index;
    begin
      decisions = {BEAT_HARD_W{1'b0}};
      for (bit_index = 0; bit_index < BEAT_HARD_W; bit_index = bit_index + 1) begin
        decisions[bit_index] = values[SOFT_W*bit_index+SOFT_W-1];
      end
      hard_decisions = decisions;
    end
  endfunction

  function [PART_W-1:0] ones;
    input [7:0] bits;
    integer bit_index;
    begin
      ones = {PART_W{1'b0}};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        ones = ones + {{(PART_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // SOFT VALUES
  reg [BEAT_SOFT_W-1:0] beat_soft;
  reg [SYM_W-1:0] coordinate_i;
  reg [SYM_W-1:0] coordinate_q;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      coordinate_i = rot_data[SLOT_W*slot+:SYM_W];
      coordinate_q = rot_data[SLOT_W*slot+SYM_W+:SYM_W];
      beat_soft[SYMBOL_SOFT_W*slot+:SYMBOL_SOFT_W] = {
        amplitude_soft(coordinate_q, level),
        coordinate_q,
        amplitude_soft(coordinate_i, level),
        coordinate_i
      };
    end
  end

  // HISTORY
  // Entry 0 is the newest valid beat. Only the soft values of entries 0..4 are
  // kept, the older entries keep their hard decisions.
  reg [SOFT_BEATS*BEAT_SOFT_W-1:0] soft_history_reg;
  reg [(HISTORY-SOFT_BEATS)*BEAT_HARD_W-1:0] hard_history_reg;
  reg [HISTORY*AGE_W-1:0] age_reg;  // cycles since each entry was on rot_data
  reg [HISTORY-1:0] filled_reg;  // entry taken after the last reset
  reg valid_1_reg;
  reg [AGE_W-1:0] age_older;

  always @(posedge clk) begin
    if (rot_valid) begin
      soft_history_reg <= {soft_history_reg[(SOFT_BEATS-1)*BEAT_SOFT_W-1:0], beat_soft};
      hard_history_reg <= {
        hard_history_reg[(HISTORY-SOFT_BEATS-1)*BEAT_HARD_W-1:0],
        hard_decisions(soft_history_reg[(SOFT_BEATS-1)*BEAT_SOFT_W+:BEAT_SOFT_W])
      };
    end
  end

  reg [HISTORY*AGE_W-1:0] age_next;

  always @(*) begin
    for (entry = 0; entry < HISTORY; entry = entry + 1) begin
      if (!rot_valid) age_older = age_reg[AGE_W*entry+:AGE_W];
      else if (entry == 0) age_older = {AGE_W{1'b0}};
      else age_older = age_reg[AGE_W*(entry-1)+:AGE_W];
      age_next[AGE_W*entry+:AGE_W] = (age_older == AGE_MAX) ? AGE_MAX : age_older + 1'b1;
    end
  end

  always @(posedge clk) begin
    age_reg <= age_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      filled_reg  <= {HISTORY{1'b0}};
      valid_1_reg <= 1'b0;
    end else begin
      if (rot_valid) filled_reg <= {filled_reg[HISTORY-2:0], 1'b1};
      valid_1_reg <= rot_valid;
    end
  end

  // HEADER BITS AT BOTH OFFSETS
  // Frame symbol m of a header at offset o (slot 2o) is pair k = m/2 counted
  // from the header start, in entry 7 + o - (k + o)/2, slot 2((k + o) mod 2) + m mod 2.
  wire [HISTORY*BEAT_HARD_W-1:0] hard_history;
  wire [SOFT_BEATS*BEAT_SOFT_W-1:0] soft_history = soft_history_reg;
  reg [4*BITS-1:0] header_bits;  // (offset, polarization)

  genvar h;
  generate
    for (h = 0; h < SOFT_BEATS; h = h + 1) begin : g_hard
      assign hard_history[BEAT_HARD_W*h+:BEAT_HARD_W] = hard_decisions(
          soft_history[BEAT_SOFT_W*h+:BEAT_SOFT_W]
      );
    end
  endgenerate
  assign hard_history[HISTORY*BEAT_HARD_W-1:SOFT_BEATS*BEAT_HARD_W] = hard_history_reg;

  reg [4:0] pair;
  reg [4:0] beat_entry;
  reg [1:0] pair_slot;
  reg offset;
  reg [4:0] word_pair;
  reg [4:0] word_entry;
  reg [1:0] word_slot;
  reg word_offset;

  always @(*) begin
    for (index = 0; index < 32; index = index + 1) begin
      // index = (offset, polarization, pair of the alignment word)
      offset = index[4];
      pair = {2'b00, index[2:0]};
      beat_entry = 5'd7 + {4'd0, offset} - ((pair + {4'd0, offset}) >> 1);
      pair_slot = {pair[0] ^ offset, index[3]};
      header_bits[BITS*index[4:3]+4*index[2:0]+:4] =
          hard_history[BEAT_HARD_W*beat_entry+4*pair_slot+:4];
    end
  end

  always @(*) begin
    for (index = 0; index < 2 * WORD_SYMBOLS; index = index + 1) begin
      // index = (offset, word symbol i), frame symbol 16 + i in pair 8 + i/2
      word_offset = index[4];
      word_pair = {2'b01, index[3:1]};
      word_entry = 5'd7 + {4'd0, word_offset} - ((word_pair + {4'd0, word_offset}) >> 1);
      word_slot = {word_pair[0] ^ word_offset, index[0]};
      word_soft[WORD_SOFT_W*word_offset+SYMBOL_SOFT_W*index[3:0]+:SYMBOL_SOFT_W] =
          soft_history[BEAT_SOFT_W*word_entry+SYMBOL_SOFT_W*word_slot+:SYMBOL_SOFT_W];
    end
  end

  // POPCOUNT, FIRST HALF
  reg [16*PARTS*PART_W-1:0] parts_2_reg;  // (offset, polarization, turns, byte)
  reg valid_2_reg;
  reg [1:0] ready_2_reg;
  reg [2*AGE_W-1:0] age_2_reg;
  reg [AGE_W:0] age_sum;
  reg [BITS-1:0] mismatch;

  reg [16*PARTS*PART_W-1:0] parts_next;
  reg [2*AGE_W-1:0] age_lead;

  always @(*) begin
    for (index = 0; index < 16; index = index + 1) begin
      mismatch = header_bits[BITS*index[3:2]+:BITS] ^ pattern(index[2], index[1:0]);
      for (entry = 0; entry < PARTS; entry = entry + 1) begin
        parts_next[PART_W*(PARTS*index+entry)+:PART_W] = ones(mismatch[8*entry+:8]);
      end
    end
    for (index = 0; index < 2; index = index + 1) begin
      age_sum = {1'b0, age_reg[AGE_W*(7+index)+:AGE_W]} + AGE_LEAD;
      age_lead[AGE_W*index+:AGE_W] = (age_sum > {1'b0, AGE_MAX}) ? AGE_MAX : age_sum[AGE_W-1:0];
    end
  end

  always @(posedge clk) begin
    parts_2_reg <= parts_next;
    age_2_reg   <= age_lead;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_2_reg <= 1'b0;
      ready_2_reg <= 2'b00;
    end else begin
      valid_2_reg <= valid_1_reg;
      ready_2_reg <= filled_reg[HISTORY-1:HISTORY-2];
    end
  end

  // POPCOUNT, SECOND HALF
  reg [16*COUNT_W-1:0] count_3_reg;
  reg valid_3_reg;
  reg [1:0] ready_3_reg;
  reg [2*AGE_W-1:0] age_3_reg;

  reg [16*COUNT_W-1:0] count_next;

  always @(*) begin
    for (index = 0; index < 16; index = index + 1) begin
      count_next[COUNT_W*index+:COUNT_W] =
          {2'b00, parts_2_reg[PART_W*(PARTS*index)+:PART_W]} +
          {2'b00, parts_2_reg[PART_W*(PARTS*index+1)+:PART_W]} +
          {2'b00, parts_2_reg[PART_W*(PARTS*index+2)+:PART_W]} +
          {2'b00, parts_2_reg[PART_W*(PARTS*index+3)+:PART_W]};
    end
  end

  always @(posedge clk) begin
    count_3_reg <= count_next;
    age_3_reg   <= age_2_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_3_reg <= 1'b0;
      ready_3_reg <= 2'b00;
    end else begin
      valid_3_reg <= valid_2_reg;
      ready_3_reg <= ready_2_reg;
    end
  end

  // NEAREST PATTERN
  // Patterns are at least 14 bits apart, so at most one turn count lies within
  // the largest threshold of the data half or of its complement.
  reg [4*DIST_W-1:0] distance_4_reg;
  reg [4*QUAD_W-1:0] turns_4_reg;
  reg [3:0] fill_4_reg;
  reg valid_4_reg;
  reg [1:0] ready_4_reg;
  reg [2*AGE_W-1:0] age_4_reg;
  reg [COUNT_W-1:0] count;
  reg [DIST_W-1:0] nearest;
  reg [QUAD_W-1:0] nearest_turns;
  reg nearest_fill;

  reg [4*DIST_W-1:0] distance_next;
  reg [4*QUAD_W-1:0] turns_next;
  reg [3:0] fill_next;

  always @(*) begin
    for (index = 0; index < 4; index = index + 1) begin
      nearest = DIST_NONE;
      nearest_turns = {QUAD_W{1'b0}};
      nearest_fill = 1'b0;
      for (entry = 0; entry < 4; entry = entry + 1) begin
        count = count_3_reg[COUNT_W*(4*index+entry)+:COUNT_W];
        if (count <= NEAR_MAX) begin
          nearest = count[DIST_W-1:0];
          nearest_turns = entry[QUAD_W-1:0];
          nearest_fill = 1'b0;
        end
        if (count >= FAR_MIN) begin
          nearest = {DIST_W{1'b0}} - count[DIST_W-1:0];  // 32 - count
          nearest_turns = entry[QUAD_W-1:0];
          nearest_fill = 1'b1;
        end
      end
      distance_next[DIST_W*index+:DIST_W] = nearest;
      turns_next[QUAD_W*index+:QUAD_W] = nearest_turns;
      fill_next[index] = nearest_fill;
    end
  end

  always @(posedge clk) begin
    distance_4_reg <= distance_next;
    turns_4_reg    <= turns_next;
    fill_4_reg     <= fill_next;
    age_4_reg      <= age_3_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_4_reg <= 1'b0;
      ready_4_reg <= 2'b00;
    end else begin
      valid_4_reg <= valid_3_reg;
      ready_4_reg <= ready_3_reg;
    end
  end

  assign word_turns = turns_4_reg;

  // ALIGNMENT WITH THE WORD CHECKS
  reg [4*DIST_W-1:0] distance_5_reg;
  reg [4*QUAD_W-1:0] turns_5_reg;
  reg [3:0] fill_5_reg;
  reg valid_5_reg;
  reg [1:0] ready_5_reg;
  reg [2*AGE_W-1:0] age_5_reg;

  always @(posedge clk) begin
    distance_5_reg <= distance_4_reg;
    turns_5_reg    <= turns_4_reg;
    fill_5_reg     <= fill_4_reg;
    age_5_reg      <= age_4_reg;
    distance       <= distance_5_reg;
    turns          <= turns_5_reg;
    fill           <= fill_5_reg;
    position_age   <= age_5_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_5_reg    <= 1'b0;
      ready_5_reg    <= 2'b00;
      beat_valid     <= 1'b0;
      position_ready <= 2'b00;
    end else begin
      valid_5_reg    <= valid_4_reg;
      ready_5_reg    <= ready_4_reg;
      beat_valid     <= valid_5_reg;
      position_ready <= ready_5_reg;
    end
  end

endmodule
