// Dematcher index unit: resolves the carries and rounds up each block's index to its k input bits.
`include "nyk_defs.vh"

module nyk_dm_dematch_index #(
    parameter LIFT = `NYK_LIFT,
    parameter WAIT_W = 3,
    parameter CHUNK_W = 24
) (
    input wire clk,
    input wire rst,

    // INDEX IN (every field zero while index_valid is low)
    input wire                       index_valid,
    input wire [         LIFT/2-1:0] index_upper,
    input wire [         LIFT/2-1:0] index_carry,
    input wire [`NYK_DM_RANGE_W-1:0] index_bottom,
    input wire [`NYK_DM_COUNT_W-1:0] index_shifts,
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
  localparam [COUNT_W-1:0] RANGE_BITS = RANGE_W;

  // INPUT
  reg               in_valid_reg;
  reg [      N-1:0] in_upper_reg;
  reg [      N-1:0] in_carry_reg;
  reg [RANGE_W-1:0] in_bottom_reg;
  reg [COUNT_W-1:0] in_shifts_reg;
  reg [ SIZE_W-1:0] in_size_reg;
  reg               in_error_reg;
  reg [ WAIT_W-1:0] in_wait_reg;

  always @(posedge clk) begin
    in_upper_reg  <= index_upper;
    in_carry_reg  <= index_carry;
    in_bottom_reg <= index_bottom;
    in_shifts_reg <= index_shifts;
    in_size_reg   <= index_size;
    in_error_reg  <= index_error;
    in_wait_reg   <= index_wait;
  end

  // ROUND-UP TERM AND CARRY-SAVE SUM
  // low + 2^m - 1 with m = 12 + s - k, taken as three addends and
  // compressed to two before the carries are resolved.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] drop_full = RANGE_BITS + in_shifts_reg - {1'b0, in_size_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] drop = drop_full[3:0];  // m, 11..14 for every W >= 1
  wire [PADDED-1:0] round_up = ~({PADDED{1'b1}} << drop);
  wire [PADDED-1:0] low_term = {{(PADDED - N - RANGE_W) {1'b0}}, in_upper_reg, in_bottom_reg};
  wire [PADDED-1:0] carry_term = {{(PADDED - N - RANGE_W) {1'b0}}, in_carry_reg, {RANGE_W{1'b0}}};
  wire [PADDED-1:0] save_sum = low_term ^ carry_term ^ round_up;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PADDED-1:0] save_majority = (low_term & carry_term) | (low_term & round_up) | (carry_term & round_up);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] size_mask = ~({N{1'b1}} << in_size_reg);

  // CARRY RESOLUTION
  // One chunk of the sum is added per cycle. Stage j holds the two addends
  // with the lowest j chunks of the sum already in the first.
  reg [PADDED-1:0] first_reg[0:CHUNKS];
  reg [PADDED-1:0] second_reg[0:CHUNKS];
  // The carry out of the top chunk is dropped, as x is taken mod 2^k.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CHUNKS:0] carry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [3:0] drop_reg[0:CHUNKS];
  reg [N-1:0] mask_reg[0:CHUNKS];
  reg [CHUNKS:0] valid_reg;
  reg [CHUNKS:0] error_reg;
  reg [WAIT_W-1:0] wait_reg[0:CHUNKS];

  wire [CHUNKS*(CHUNK_W+1)-1:0] chunk_sums;

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      assign chunk_sums[chunk*(CHUNK_W+1)+:CHUNK_W+1] = {1'b0, first_reg[chunk][chunk*CHUNK_W+:CHUNK_W]}
          + {1'b0, second_reg[chunk][chunk*CHUNK_W+:CHUNK_W]} + {{CHUNK_W{1'b0}}, carry_reg[chunk]};
    end
  endgenerate

  integer stage;

  always @(posedge clk) begin
    first_reg[0]  <= save_sum;
    second_reg[0] <= {save_majority[PADDED-2:0], 1'b0};
    carry_reg[0]  <= 1'b0;
    drop_reg[0]   <= drop;
    mask_reg[0]   <= size_mask;
    error_reg[0]  <= in_error_reg;
    wait_reg[0]   <= in_wait_reg;
    for (stage = 0; stage < CHUNKS; stage = stage + 1) begin
      first_reg[stage+1]                         <= first_reg[stage];
      first_reg[stage+1][stage*CHUNK_W+:CHUNK_W] <= chunk_sums[stage*(CHUNK_W+1)+:CHUNK_W];
      second_reg[stage+1]                        <= second_reg[stage];
      carry_reg[stage+1]                         <= chunk_sums[stage*(CHUNK_W+1)+CHUNK_W];
      drop_reg[stage+1]                          <= drop_reg[stage];
      mask_reg[stage+1]                          <= mask_reg[stage];
      error_reg[stage+1]                         <= error_reg[stage];
      wait_reg[stage+1]                          <= wait_reg[stage];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      valid_reg    <= {(CHUNKS + 1) {1'b0}};
    end else begin
      in_valid_reg <= index_valid;
      valid_reg    <= {valid_reg[CHUNKS-1:0], in_valid_reg};
    end
  end

  // INPUT BITS
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [PADDED-1:0] rounded = first_reg[CHUNKS] >> drop_reg[CHUNKS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     N-1:0] value = rounded[N-1:0] & mask_reg[CHUNKS];

  // FIXED LATENCY
  // A block that waited in the queue is held here for the cycles it did
  // not wait, so every result leaves the same number of cycles after its
  // block came in. Two results never meet in one position, because their
  // blocks came in different cycles.
  reg     [MAX_WAIT:0] line_valid_reg;
  reg     [     N-1:0] line_data_reg                                      [0:MAX_WAIT];
  reg     [MAX_WAIT:0] line_error_reg;
  wire    [WAIT_W-1:0] position = MAX_WAIT[WAIT_W-1:0] - wait_reg[CHUNKS];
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
      if (valid_reg[CHUNKS]) begin
        line_valid_reg[position] <= 1'b1;
        line_data_reg[position]  <= value;
        line_error_reg[position] <= error_reg[CHUNKS];
      end
    end
  end

  assign result_valid        = line_valid_reg[0];
  assign result_data         = line_data_reg[0];
  assign result_weight_error = line_error_reg[0];

endmodule
