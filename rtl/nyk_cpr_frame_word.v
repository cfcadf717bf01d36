// Control words of the headers at both slot offsets, read under the matched rotations.
`include "nyk_defs.vh"

module nyk_cpr_frame_word (
    input  wire                                                       clk,
    input  wire [                         2*`NYK_CPR_WORD_SOFT_W-1:0] word_soft,   // cycle 1
    input  wire [                              4*`NYK_CPR_QUAD_W-1:0] word_turns,  // cycle 4
    output reg  [                       2*`NYK_CPR_WORD_READINGS-1:0] word_valid,  // cycle 6
    output reg  [2*`NYK_CPR_WORD_READINGS*`NYK_CPR_WORD_FIELDS_W-1:0] word_fields
);

  localparam SOFT_W = `NYK_CPR_SOFT_VALUE_W;
  localparam SUM_W = SOFT_W + 1;
  localparam SYMBOL_SOFT_W = 4 * SOFT_W;
  localparam WORD_SOFT_W = `NYK_CPR_WORD_SOFT_W;
  localparam COPY_SYMBOLS = 8;
  localparam COPIES = 3;  // combined, first, second, in the order they are tried
  localparam FLAGS = 6;  // I < 0, I > 0, aI < 0, Q < 0, Q > 0, aQ < 0
  localparam OFFSET_FLAGS_W = COPIES * COPY_SYMBOLS * FLAGS;
  localparam READINGS = `NYK_CPR_WORD_READINGS;
  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam WORD_W = `NYK_CW_BITS;
  localparam FIELDS_W = `NYK_CPR_WORD_FIELDS_W;
  localparam [`NYK_RATE_W-1:0] RATE_MAX = `NYK_RATE_MAX;

  // READINGS (0 reads both polarizations under their matched rotations)
  localparam READ_X = 1;
  localparam READ_Y = 2;
  localparam READ_NONE = 3;

  integer offset;
  integer symbol;

  // Signs of the soft values that any quarter turn can make of a symbol
  function [FLAGS-1:0] sign_flags;
    input [SUM_W-1:0] value_i;
    input [SUM_W-1:0] amplitude_i;
    input [SUM_W-1:0] value_q;
    input [SUM_W-1:0] amplitude_q;
    begin
      sign_flags = {
        amplitude_q[SUM_W-1],
        !value_q[SUM_W-1] && (value_q != {SUM_W{1'b0}}),
        value_q[SUM_W-1],
        amplitude_i[SUM_W-1],
        !value_i[SUM_W-1] && (value_i != {SUM_W{1'b0}}),
        value_i[SUM_W-1]
      };
    end
  endfunction

  function [SUM_W-1:0] widen;
    input [SOFT_W-1:0] value;
    begin
      widen = {value[SOFT_W-1], value};
    end
  endfunction

  // Bits (sI, aI, sQ, aQ) of a symbol turned back by a number of quarter turns
  function [3:0] turned_bits;
    input [FLAGS-1:0] flags;
    input [QUAD_W-1:0] quarter_turns;
    reg negative_i;
    reg positive_i;
    reg amplitude_i;
    reg negative_q;
    reg positive_q;
    reg amplitude_q;
    begin
      {amplitude_q, positive_q, negative_q, amplitude_i, positive_i, negative_i} = flags;
      case (quarter_turns)
        2'd0: turned_bits = {amplitude_q, negative_q, amplitude_i, negative_i};
        2'd1: turned_bits = {amplitude_i, positive_i, amplitude_q, negative_q};
        2'd2: turned_bits = {amplitude_q, positive_q, amplitude_i, positive_i};
        default: turned_bits = {amplitude_i, negative_i, amplitude_q, positive_q};
      endcase
    end
  endfunction

  // SOFT COMBINING
  reg [2*OFFSET_FLAGS_W-1:0] flags_next;
  reg [SYMBOL_SOFT_W-1:0] first_soft;
  reg [SYMBOL_SOFT_W-1:0] second_soft;
  reg [4*SUM_W-1:0] first_wide;
  reg [4*SUM_W-1:0] second_wide;
  reg [4*SUM_W-1:0] sum;
  integer part;

  always @(*) begin
    for (offset = 0; offset < 2; offset = offset + 1) begin
      for (symbol = 0; symbol < COPY_SYMBOLS; symbol = symbol + 1) begin
        first_soft = word_soft[WORD_SOFT_W*offset+SYMBOL_SOFT_W*symbol+:SYMBOL_SOFT_W];
        second_soft =
            word_soft[WORD_SOFT_W*offset+SYMBOL_SOFT_W*(COPY_SYMBOLS+symbol)+:SYMBOL_SOFT_W];
        for (part = 0; part < 4; part = part + 1) begin
          first_wide[SUM_W*part+:SUM_W] = widen(first_soft[SOFT_W*part+:SOFT_W]);
          second_wide[SUM_W*part+:SUM_W] = widen(second_soft[SOFT_W*part+:SOFT_W]);
          sum[SUM_W*part+:SUM_W] = first_wide[SUM_W*part+:SUM_W] + second_wide[SUM_W*part+:SUM_W];
        end
        flags_next[OFFSET_FLAGS_W*offset+FLAGS*symbol+:FLAGS] =
            sign_flags(sum[0+:SUM_W], sum[SUM_W+:SUM_W], sum[2*SUM_W+:SUM_W], sum[3*SUM_W+:SUM_W]);
        flags_next[OFFSET_FLAGS_W*offset+FLAGS*(COPY_SYMBOLS+symbol)+:FLAGS] = sign_flags(
          first_wide[0+:SUM_W],
          first_wide[SUM_W+:SUM_W],
          first_wide[2*SUM_W+:SUM_W],
          first_wide[3*SUM_W+:SUM_W]
        );
        flags_next[OFFSET_FLAGS_W*offset+FLAGS*(2*COPY_SYMBOLS+symbol)+:FLAGS] = sign_flags(
          second_wide[0+:SUM_W],
          second_wide[SUM_W+:SUM_W],
          second_wide[2*SUM_W+:SUM_W],
          second_wide[3*SUM_W+:SUM_W]
        );
      end
    end
  end

  // DELAY TO THE MATCHED ROTATIONS
  reg [2*OFFSET_FLAGS_W-1:0] flags_2_reg;
  reg [2*OFFSET_FLAGS_W-1:0] flags_3_reg;
  reg [2*OFFSET_FLAGS_W-1:0] flags_4_reg;

  always @(posedge clk) begin
    flags_2_reg <= flags_next;
    flags_3_reg <= flags_2_reg;
    flags_4_reg <= flags_3_reg;
  end

  // WORDS AND THEIR CHECKS
  // words are indexed (offset, reading, copy)
  reg [2*READINGS*COPIES*WORD_W-1:0] words;
  reg [QUAD_W-1:0] turns_x;
  reg [QUAD_W-1:0] turns_y;
  integer reading;
  integer copy;

  always @(*) begin
    for (offset = 0; offset < 2; offset = offset + 1) begin
      for (reading = 0; reading < READINGS; reading = reading + 1) begin
        turns_x = ((reading == READ_Y) || (reading == READ_NONE)) ?
            {QUAD_W{1'b0}} : word_turns[QUAD_W*(2*offset)+:QUAD_W];
        turns_y = ((reading == READ_X) || (reading == READ_NONE)) ?
            {QUAD_W{1'b0}} : word_turns[QUAD_W*(2*offset+1)+:QUAD_W];
        for (copy = 0; copy < COPIES; copy = copy + 1) begin
          for (symbol = 0; symbol < COPY_SYMBOLS; symbol = symbol + 1) begin
            words[WORD_W*(COPIES*(READINGS*offset+reading)+copy)+4*symbol+:4] = turned_bits(
              flags_4_reg[OFFSET_FLAGS_W*offset+FLAGS*(COPY_SYMBOLS*copy+symbol)+:FLAGS],
              (symbol % 2 == 0) ? turns_x : turns_y
            );
          end
        end
      end
    end
  end

  reg [2*READINGS*COPIES-1:0] copy_valid_5_reg;
  reg [2*READINGS*COPIES*FIELDS_W-1:0] copy_fields_5_reg;
  wire [2*READINGS*COPIES-1:0] copy_valid;

  genvar w;
  generate
    for (w = 0; w < 2 * READINGS * COPIES; w = w + 1) begin : g_check
      wire [WORD_W-1:0] word = words[WORD_W*w+:WORD_W];
      wire [15:0] crc;

      nyk_crc16 u_crc (
          .payload(word[`NYK_CW_PAYLOAD]),
          .crc    (crc)
      );

      assign copy_valid[w] = (crc == word[`NYK_CW_CRC]) &&
          (word[`NYK_CW_CURRENT] <= RATE_MAX) && (word[`NYK_CW_NEXT] <= RATE_MAX) &&
          (word[`NYK_CW_REQUEST] <= RATE_MAX);

      always @(posedge clk) begin
        copy_valid_5_reg[w] <= copy_valid[w];
        copy_fields_5_reg[FIELDS_W*w+:FIELDS_W] <= word[FIELDS_W-1:0];
      end
    end
  endgenerate

  // FIRST VALID READING
  reg [2*READINGS-1:0] valid_next;
  reg [2*READINGS*FIELDS_W-1:0] fields_next;
  integer choice;

  always @(*) begin
    for (choice = 0; choice < 2 * READINGS; choice = choice + 1) begin
      valid_next[choice] = |copy_valid_5_reg[COPIES*choice+:COPIES];
      fields_next[FIELDS_W*choice+:FIELDS_W] =
          copy_fields_5_reg[FIELDS_W*(COPIES*choice+2)+:FIELDS_W];
      for (copy = COPIES - 2; copy >= 0; copy = copy - 1) begin
        if (copy_valid_5_reg[COPIES*choice+copy]) begin
          fields_next[FIELDS_W*choice+:FIELDS_W] =
              copy_fields_5_reg[FIELDS_W*(COPIES*choice+copy)+:FIELDS_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    word_valid  <= valid_next;
    word_fields <= fields_next;
  end

endmodule
