// Dematcher index unit: resolves the carries and rounds up each block's index to its k input bits.
`include "nyk_defs.vh"

module nyk_dm_dematch_index #(
    parameter LIFT = `NYK_LIFT,
    parameter WAIT_W = 2,
    parameter CHUNK_W = 16
) (
    input wire clk,
    input wire rst,

    // INDEX IN (every field zero while index_valid is low)
    input wire                       index_valid,
    input wire [         LIFT/2-1:0] index_upper,
    input wire [         LIFT/2-1:0] index_carry,
    input wire [`NYK_DM_RANGE_W-1:0] index_bottom,
    input wire [`NYK_DM_COUNT_W-1:0] index_drop,    // m = 12 + s - k
    input wire [ `NYK_DM_SIZE_W-1:0] index_size,
    input wire                       index_error,
    input wire [         WAIT_W-1:0] index_wait,

    // RESULT
    output wire              result_valid,
    output wire [LIFT/2-1:0] result_data,         // x in its low k bits
    output wire              result_weight_error
);

  localparam N = LIFT / 2;
  localparam RANGE_W = `NYK_DM_RANGE_W;
  localparam COUNT_W = `NYK_DM_COUNT_W;
  localparam SIZE_W = `NYK_DM_SIZE_W;
  localparam WIDE = N + RANGE_W + 1;
  localparam CHUNKS = (WIDE + CHUNK_W - 1) / CHUNK_W;
  localparam PADDED = CHUNKS * CHUNK_W;
  localparam MAX_WAIT = (1 << WAIT_W) - 1;
  localparam SUM_W = CHUNK_W + 1;

  // INPUT
  reg                in_valid_reg;
  reg  [      N-1:0] in_upper_reg;
  reg  [      N-1:0] in_carry_reg;
  reg  [RANGE_W-1:0] in_bottom_reg;
  reg  [        3:0] in_drop_reg;
  reg  [ SIZE_W-1:0] in_size_reg;
  reg                in_error_reg;
  reg  [ WAIT_W-1:0] in_wait_reg;

  // m is 11..14 for every W >= 1 and 12 at W = 0, so four bits hold it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] drop_full = index_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    in_upper_reg  <= index_upper;
    in_carry_reg  <= index_carry;
    in_bottom_reg <= index_bottom;
    in_drop_reg   <= drop_full[3:0];
    in_size_reg   <= index_size;
    in_error_reg  <= index_error;
    in_wait_reg   <= index_wait;
  end

  // ROUND-UP TERM AND CHUNK SUMS
  // low + 2^m - 1 is taken as three addends, compressed to two, and each
  // chunk of the sum is formed for a carry in of 0 and of 1.
  wire [PADDED-1:0] round_up = ~({PADDED{1'b1}} << in_drop_reg);
  wire [PADDED-1:0] low_term = {{(PADDED - N - RANGE_W) {1'b0}}, in_upper_reg, in_bottom_reg};
  wire [PADDED-1:0] carry_term = {{(PADDED - N - RANGE_W) {1'b0}}, in_carry_reg, {RANGE_W{1'b0}}};
  wire [PADDED-1:0] save_sum = low_term ^ carry_term ^ round_up;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PADDED-1:0] save_majority = (low_term & carry_term) | (low_term & round_up) | (carry_term & round_up);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PADDED-1:0] save_carry = {save_majority[PADDED-2:0], 1'b0};
  wire [N-1:0] size_mask = ~({N{1'b1}} << in_size_reg);

  wire [CHUNKS*SUM_W-1:0] sums_without;
  wire [CHUNKS*SUM_W-1:0] sums_with;

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      assign sums_without[chunk*SUM_W+:SUM_W] = {1'b0, save_sum[chunk*CHUNK_W+:CHUNK_W]}
          + {1'b0, save_carry[chunk*CHUNK_W+:CHUNK_W]};
      assign sums_with[chunk*SUM_W+:SUM_W] = {1'b0, save_sum[chunk*CHUNK_W+:CHUNK_W]}
          + {1'b0, save_carry[chunk*CHUNK_W+:CHUNK_W]} + {{CHUNK_W{1'b0}}, 1'b1};
    end
  endgenerate

  reg                    sum_valid_reg;
  reg [CHUNKS*SUM_W-1:0] sums_without_reg;
  reg [CHUNKS*SUM_W-1:0] sums_with_reg;
  reg [             3:0] sum_drop_reg;
  reg [           N-1:0] sum_mask_reg;
  reg                    sum_error_reg;
  reg [      WAIT_W-1:0] sum_wait_reg;

  always @(posedge clk) begin
    sums_without_reg <= sums_without;
    sums_with_reg    <= sums_with;
    sum_drop_reg     <= in_drop_reg;
    sum_mask_reg     <= size_mask;
    sum_error_reg    <= in_error_reg;
    sum_wait_reg     <= in_wait_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg  <= 1'b0;
      sum_valid_reg <= 1'b0;
    end else begin
      in_valid_reg  <= index_valid;
      sum_valid_reg <= in_valid_reg;
    end
  end

  // CARRY SELECT AND INPUT BITS
  // The carry out of the top chunk is dropped, as x is taken mod 2^k.
  reg     [CHUNKS-1:0] chunk_carry;
  reg     [PADDED-1:0] total;
  integer              index;

  always @(*) begin
    chunk_carry[0] = 1'b0;
    for (index = 1; index < CHUNKS; index = index + 1) begin
      chunk_carry[index] = chunk_carry[index-1] ? sums_with_reg[index*SUM_W-1] : sums_without_reg[index*SUM_W-1];
    end
    for (index = 0; index < CHUNKS; index = index + 1) begin
      total[index*CHUNK_W+:CHUNK_W] = chunk_carry[index] ? sums_with_reg[index*SUM_W+:CHUNK_W]
          : sums_without_reg[index*SUM_W+:CHUNK_W];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire    [PADDED-1:0] rounded = total >> sum_drop_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     N-1:0] value = rounded[N-1:0] & sum_mask_reg;

  // FIXED LATENCY
  // A block that waited in the queue is held here for the cycles it did
  // not wait, so every result leaves the same number of cycles after its
  // block came in. Two results never meet in one position, because their
  // blocks came in different cycles.
  reg     [MAX_WAIT:0] line_valid_reg;
  reg     [     N-1:0] line_data_reg                                  [0:MAX_WAIT];
  reg     [MAX_WAIT:0] line_error_reg;
  wire    [WAIT_W-1:0] position = MAX_WAIT[WAIT_W-1:0] - sum_wait_reg;
  integer              slot;

  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= {(MAX_WAIT + 1) {1'b0}};
      line_error_reg <= {(MAX_WAIT + 1) {1'b0}};
      for (slot = 0; slot <= MAX_WAIT; slot = slot + 1) line_data_reg[slot] <= {N{1'b0}};
    end else begin
      for (slot = 0; slot < MAX_WAIT; slot = slot + 1) begin
        line_valid_reg[slot] <= line_valid_reg[slot+1];
        line_data_reg[slot]  <= line_data_reg[slot+1];
        line_error_reg[slot] <= line_error_reg[slot+1];
      end
      line_valid_reg[MAX_WAIT] <= 1'b0;
      line_data_reg[MAX_WAIT]  <= {N{1'b0}};
      line_error_reg[MAX_WAIT] <= 1'b0;
      if (sum_valid_reg) begin
        line_valid_reg[position] <= 1'b1;
        line_data_reg[position]  <= value;
        line_error_reg[position] <= sum_error_reg;
      end
    end
  end

  assign result_valid        = line_valid_reg[0];
  assign result_data         = line_data_reg[0];
  assign result_weight_error = line_error_reg[0];

endmodule
