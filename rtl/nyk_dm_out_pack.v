// Packer that joins the dematcher results of a frame into 64-bit words.
`include "nyk_defs.vh"

module nyk_dm_out_pack #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    // RESULTS
    input wire                      result_valid,
    input wire [        LIFT/2-1:0] result_data,
    input wire [`NYK_DM_SIZE_W-1:0] result_size,
    input wire                      result_slot,
    input wire                      result_last,
    input wire                      group_clear,

    // WORD STORE, EVEN AND ODD WORDS
    output wire                                 even_write_enable,
    output wire [$clog2(7 * LIFT / 32 + 1)-1:0] even_write_addr,
    output wire [              `NYK_INFO_W-1:0] even_write_data,
    output wire                                 odd_write_enable,
    output wire [$clog2(7 * LIFT / 32 + 1)-1:0] odd_write_addr,
    output wire [              `NYK_INFO_W-1:0] odd_write_data,

    // LAST PARTIAL WORD OF A FRAME
    output wire                   tail_valid,
    output wire                   tail_slot,
    output wire [`NYK_INFO_W-1:0] tail_data
);

  localparam N = LIFT / 2;
  localparam INFO_W = `NYK_INFO_W;
  localparam SPAN_W = 3 * INFO_W;
  localparam AMOUNT_W = 8;
  localparam FINISH_W = 8;
  localparam FILL_W = 6;
  localparam WORDS = 7 * LIFT / 32;  // 28 blocks of at most N - 1 bits
  localparam INDEX_W = $clog2(WORDS + 1);
  localparam AMOUNT_START = INFO_W + N;
  localparam [AMOUNT_W-1:0] AMOUNT_BASE = AMOUNT_START[AMOUNT_W-1:0];

  integer               i;

  // STAGE 0: ALIGN TO THE FILL
  // A frame with a framing error can end without a last result, and then
  // group_clear starts the next frame at the first bit.
  // Block x enters the stream most significant bit first. The reversed
  // block sits above one spare word, so one right shift by
  // 64 + N - k - fill puts its first bit at the fill position.
  reg     [ FILL_W-1:0] fill_reg;
  reg     [INDEX_W-1:0] base_reg;
  reg     [      N-1:0] masked;
  reg     [ SPAN_W-1:0] span;

  always @(*) begin
    masked = result_data & ~({N{1'b1}} << result_size);
    span   = {SPAN_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      span[INFO_W+i] = masked[N-1-i];
    end
  end

  wire [FINISH_W-1:0] finish = {2'b00, fill_reg} + {1'b0, result_size};
  wire [AMOUNT_W-1:0] amount = AMOUNT_BASE - {1'b0, result_size} - {2'b00, fill_reg};

  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= {FILL_W{1'b0}};
      base_reg <= {INDEX_W{1'b0}};
    end else if (group_clear | result_valid) begin
      if (group_clear | result_last) begin
        fill_reg <= {FILL_W{1'b0}};
        base_reg <= {INDEX_W{1'b0}};
      end else begin
        fill_reg <= finish[FILL_W-1:0];
        base_reg <= base_reg + {{(INDEX_W - 2) {1'b0}}, finish[FINISH_W-1:FILL_W]};
      end
    end
  end

  // STAGES 1 TO 3: SHIFT
  reg [         2:0] valid_reg;
  reg [  SPAN_W-1:0] span_reg     [0:2];
  reg [AMOUNT_W-1:0] amount_reg   [0:2];
  reg [         1:0] full_reg     [0:2];
  reg [ INDEX_W-1:0] base_line_reg[0:2];
  reg [         2:0] slot_reg;
  reg [         2:0] last_reg;
  reg [         2:0] clear_reg;

  always @(posedge clk) begin
    if (rst) valid_reg <= 3'b000;
    else valid_reg <= {valid_reg[1:0], result_valid};
  end

  always @(posedge clk) begin
    span_reg[0]      <= span;
    amount_reg[0]    <= amount;
    full_reg[0]      <= finish[FINISH_W-1:FILL_W];
    base_line_reg[0] <= base_reg;
    span_reg[1]      <= span_reg[0] >> {amount_reg[0][7:6], 6'd0};
    span_reg[2]      <= span_reg[1] >> {amount_reg[1][5:3], 3'd0};
    for (i = 1; i < 3; i = i + 1) begin
      amount_reg[i]    <= amount_reg[i-1];
      full_reg[i]      <= full_reg[i-1];
      base_line_reg[i] <= base_line_reg[i-1];
    end
    slot_reg <= {slot_reg[1:0], result_slot};
    last_reg <= {last_reg[1:0], result_last};
  end

  always @(posedge clk) begin
    if (rst) clear_reg <= 3'b000;
    else clear_reg <= {clear_reg[1:0], group_clear};
  end

  // STAGE 4: MERGE
  // A result can complete two words at once when k is above 64, and the two
  // go to the even and the odd word store.
  reg  [ INFO_W-1:0] acc_reg;
  reg  [ INFO_W-1:0] acc_next;
  wire [ SPAN_W-1:0] aligned = span_reg[2] >> amount_reg[2][2:0];
  wire [ INFO_W-1:0] word_low = acc_reg | aligned[INFO_W-1:0];
  wire [ INFO_W-1:0] word_mid = aligned[2*INFO_W-1:INFO_W];
  wire [ INFO_W-1:0] word_high = aligned[SPAN_W-1:2*INFO_W];
  wire [        1:0] merge_full = full_reg[2];
  wire [INDEX_W-1:0] merge_base = base_line_reg[2];
  wire [INDEX_W-2:0] merge_half = merge_base[INDEX_W-1:1];
  wire [INDEX_W-2:0] merge_half_next = merge_half + 1'b1;
  wire               merge_slot = slot_reg[2];
  wire               merge_valid = valid_reg[2];
  wire               low_full = merge_valid & (merge_full != 2'b00);
  wire               mid_full = merge_valid & merge_full[1];

  always @(*) begin
    if (mid_full) acc_next = word_high;
    else if (low_full) acc_next = word_mid;
    else acc_next = word_low;
  end

  always @(posedge clk) begin
    if (rst) acc_reg <= {INFO_W{1'b0}};
    else if (clear_reg[2]) acc_reg <= {INFO_W{1'b0}};
    else if (merge_valid) acc_reg <= last_reg[2] ? {INFO_W{1'b0}} : acc_next;
  end

  // STAGE 5: WRITE
  // The writes are registered, so the merge does not also drive the
  // decode of the word stores.
  reg               even_enable_reg;
  reg [INDEX_W-1:0] even_addr_reg;
  reg [ INFO_W-1:0] even_data_reg;
  reg               odd_enable_reg;
  reg [INDEX_W-1:0] odd_addr_reg;
  reg [ INFO_W-1:0] odd_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      even_enable_reg <= 1'b0;
      odd_enable_reg  <= 1'b0;
    end else begin
      even_enable_reg <= merge_base[0] ? mid_full : low_full;
      odd_enable_reg  <= merge_base[0] ? low_full : mid_full;
    end
  end

  always @(posedge clk) begin
    even_addr_reg <= {merge_slot, merge_base[0] ? merge_half_next : merge_half};
    even_data_reg <= merge_base[0] ? word_mid : word_low;
    odd_addr_reg  <= {merge_slot, merge_half};
    odd_data_reg  <= merge_base[0] ? word_low : word_mid;
  end

  assign even_write_enable = even_enable_reg;
  assign even_write_addr   = even_addr_reg;
  assign even_write_data   = even_data_reg;
  assign odd_write_enable  = odd_enable_reg;
  assign odd_write_addr    = odd_addr_reg;
  assign odd_write_data    = odd_data_reg;

  assign tail_valid        = merge_valid & last_reg[2];
  assign tail_slot         = merge_slot;
  assign tail_data         = acc_next;

endmodule
