// Client input gearbox that hands out matcher blocks and raw beats in stream order.
`include "nyk_defs.vh"

module nyk_dm_in #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                        clk,
    input  wire                        rst,
    // Client stream
    input  wire [     `NYK_INFO_W-1:0] s_data_tdata,
    input  wire                        s_data_tvalid,
    output wire                        s_data_tready,
    // Settings
    input  wire                        tx_enable,
    input  wire [`NYK_DM_WEIGHT_W-1:0] tx_weight,
    // Frame unit
    input  wire                        frame_grant,
    output reg                         begin_valid,
    output reg  [`NYK_DM_WEIGHT_W-1:0] begin_weight,
    output reg                         raw_valid,
    output reg  [     `NYK_INFO_W-1:0] raw_data,
    // Matcher
    output wire                        block_valid,
    output wire [          LIFT/2-1:0] block_data,
    output wire [`NYK_DM_WEIGHT_W-1:0] block_weight,
    input  wire                        block_ready,
    // Registers
    output wire                        tx_underrun
);

  localparam N = LIFT / 2;
  localparam BEAT_W = `NYK_INFO_W;
  localparam SPAN_W = (N > BEAT_W) ? N : BEAT_W;  // the widest take
  localparam BUFFER_W = SPAN_W + BEAT_W;
  localparam COUNT_W = $clog2(BUFFER_W + 1);
  localparam FRAME_BEATS = 24 * LIFT / BEAT_W;
  localparam RAW_BEATS = `NYK_DM_RAW_COLS * LIFT / BEAT_W;
  localparam RAW_INDEX_W = $clog2(FRAME_BEATS);
  localparam BLOCKS = `NYK_DM_BLOCKS;
  localparam BLOCK_INDEX_W = `NYK_DM_BLOCK_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam SIZE_W = `NYK_DM_SIZE_W;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_BLOCKS = 2'd1;
  localparam [1:0] STATE_RAW = 2'd2;

  localparam [31:0] ROOM_VALUE = BUFFER_W - BEAT_W;
  localparam [31:0] LAST_SHAPED_VALUE = RAW_BEATS - 1;
  localparam [31:0] LAST_UNSHAPED_VALUE = FRAME_BEATS - 1;
  localparam [31:0] LAST_BLOCK_VALUE = BLOCKS - 1;
  localparam [COUNT_W-1:0] BEAT_BITS = BEAT_W;
  localparam [COUNT_W-1:0] ROOM_LIMIT = ROOM_VALUE[COUNT_W-1:0];
  localparam [RAW_INDEX_W-1:0] LAST_RAW_SHAPED = LAST_SHAPED_VALUE[RAW_INDEX_W-1:0];
  localparam [RAW_INDEX_W-1:0] LAST_RAW_UNSHAPED = LAST_UNSHAPED_VALUE[RAW_INDEX_W-1:0];
  localparam [BLOCK_INDEX_W-1:0] LAST_BLOCK = LAST_BLOCK_VALUE[BLOCK_INDEX_W-1:0];

  // STATE
  reg  [              1:0] state_reg;
  reg  [     BUFFER_W-1:0] bits_reg;  // first stream bit at the top
  reg  [      COUNT_W-1:0] count_reg;
  reg  [     WEIGHT_W-1:0] weight_reg;
  reg  [       SIZE_W-1:0] size_reg;
  reg  [            N-1:0] mask_reg;
  reg  [BLOCK_INDEX_W-1:0] block_index_reg;
  reg  [  RAW_INDEX_W-1:0] raw_index_reg;
  reg  [  RAW_INDEX_W-1:0] raw_last_reg;

  // INPUT SIZE OF THE NEXT FRAME
  wire [       SIZE_W-1:0] size;

  nyk_dm_size_table #(
      .LIFT(LIFT)
  ) u_nyk_dm_size_table (
      .weight(tx_weight),
      .size  (size)
  );

  wire [N-1:0] size_mask = ~({N{1'b1}} >> size);

  // ONE OPERATION A CYCLE
  // Taking and appending are never done in the same cycle, so that each
  // path holds one barrel shift. A frame needs at most 96 appends and
  // 96 takes in a frame period of at least 456 cycles.
  wire take_block = (state_reg == STATE_BLOCKS) && block_ready &&
      (count_reg >= {{(COUNT_W - SIZE_W) {1'b0}}, size_reg});
  wire take_raw = (state_reg == STATE_RAW) && (count_reg >= BEAT_BITS);
  wire take = take_block || take_raw;
  wire active = (state_reg != STATE_IDLE) || tx_enable;
  wire room = count_reg <= ROOM_LIMIT;
  // A frame begins only with its first bit held, so that W is sampled no
  // earlier than the cycle in which that bit's beat was taken.
  wire start = (state_reg == STATE_IDLE) && tx_enable && frame_grant &&
      (count_reg != {COUNT_W{1'b0}});

  assign s_data_tready = !rst && active && room && !take;
  assign tx_underrun   = s_data_tready && !s_data_tvalid;

  wire accept = s_data_tvalid && s_data_tready;

  // BIT ORDER
  // Beat bit 0 is the earliest stream bit, so beats are reversed on the way
  // in and raw beats on the way out.
  reg [BEAT_W-1:0] beat_reversed;
  reg [BEAT_W-1:0] raw_reversed;
  integer bit_index;
  always @(*) begin
    for (bit_index = 0; bit_index < BEAT_W; bit_index = bit_index + 1) begin
      beat_reversed[BEAT_W-1-bit_index] = s_data_tdata[bit_index];
      raw_reversed[BEAT_W-1-bit_index]  = bits_reg[BUFFER_W-BEAT_W+bit_index];
    end
  end

  wire [BUFFER_W-1:0] placed = {beat_reversed, {SPAN_W{1'b0}}} >> count_reg;
  wire [BUFFER_W-1:0] after_block = bits_reg << size_reg;
  wire [BUFFER_W-1:0] after_raw = {bits_reg[BUFFER_W-BEAT_W-1:0], {BEAT_W{1'b0}}};

  // GEARBOX
  always @(posedge clk) begin
    if (rst) begin
      bits_reg  <= {BUFFER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else if (take_block) begin
      bits_reg  <= after_block;
      count_reg <= count_reg - {{(COUNT_W - SIZE_W) {1'b0}}, size_reg};
    end else if (take_raw) begin
      bits_reg  <= after_raw;
      count_reg <= count_reg - BEAT_BITS;
    end else if (accept) begin
      bits_reg  <= bits_reg | placed;
      count_reg <= count_reg + BEAT_BITS;
    end
  end

  // FRAME SEQUENCE
  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= STATE_IDLE;
      weight_reg      <= {WEIGHT_W{1'b0}};
      size_reg        <= {SIZE_W{1'b0}};
      mask_reg        <= {N{1'b0}};
      block_index_reg <= {BLOCK_INDEX_W{1'b0}};
      raw_index_reg   <= {RAW_INDEX_W{1'b0}};
      raw_last_reg    <= {RAW_INDEX_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            weight_reg      <= tx_weight;
            size_reg        <= size;
            mask_reg        <= size_mask;
            block_index_reg <= {BLOCK_INDEX_W{1'b0}};
            raw_index_reg   <= {RAW_INDEX_W{1'b0}};
            if (tx_weight == {WEIGHT_W{1'b0}}) begin
              state_reg    <= STATE_RAW;
              raw_last_reg <= LAST_RAW_UNSHAPED;
            end else begin
              state_reg    <= STATE_BLOCKS;
              raw_last_reg <= LAST_RAW_SHAPED;
            end
          end
        end
        STATE_BLOCKS: begin
          if (take_block) begin
            block_index_reg <= block_index_reg + 1'b1;
            if (block_index_reg == LAST_BLOCK) state_reg <= STATE_RAW;
          end
        end
        STATE_RAW: begin
          if (take_raw) begin
            raw_index_reg <= raw_index_reg + 1'b1;
            if (raw_index_reg == raw_last_reg) state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign block_valid  = take_block;
  assign block_data   = bits_reg[BUFFER_W-1-:N] & mask_reg;
  assign block_weight = weight_reg;

  always @(posedge clk) begin
    if (rst) begin
      begin_valid <= 1'b0;
      raw_valid   <= 1'b0;
    end else begin
      begin_valid <= start;
      raw_valid   <= take_raw;
    end
  end

  always @(posedge clk) begin
    if (start) begin_weight <= tx_weight;
    if (take_raw) raw_data <= raw_reversed;
  end

endmodule
