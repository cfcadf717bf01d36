// Read side of the decoder: shifters, message store, Q and the check-node lanes.
`include "nyk_defs.vh"

module nyk_dec_datapath #(
    parameter LIFT = `NYK_LIFT,
    parameter LIFT_W = 8,
    parameter ENTRY_W = 3,
    parameter QADDR_W = 5,
    parameter MSG_W = 2 * `NYK_MAG_W + `NYK_EDGE_W + 2 * `NYK_MAX_PAIRS,
    parameter WBMSG_W = 2 * `NYK_MAG_W + `NYK_EDGE_W + 1,
    parameter QWORD_W = 2 * (`NYK_POST_W + 1)
) (
    input wire clk,
    input wire rst,

    input wire [`NYK_BUFFERS-1:0] decode_start,

    // ISSUE
    input wire                        issue_valid,
    input wire [   `NYK_BUF_ID_W-1:0] issue_buffer,
    input wire [     `NYK_SLOT_W-1:0] issue_slot,
    input wire [      `NYK_ROW_W-1:0] issue_row,
    input wire [     `NYK_PAIR_W-1:0] issue_pair,
    input wire                        issue_first,
    input wire                        issue_last,
    input wire                        issue_lane,
    input wire [         ENTRY_W-1:0] issue_entry,
    input wire [         QADDR_W-1:0] issue_q_address,
    input wire                        issue_used_a,
    input wire                        issue_used_b,
    input wire [    `NYK_SHIFT_W-1:0] issue_shift_a,
    input wire [    `NYK_SHIFT_W-1:0] issue_shift_b,
    input wire [    `NYK_SHIFT_W-1:0] issue_rotation_a,
    input wire [    `NYK_SHIFT_W-1:0] issue_rotation_b,
    input wire [`NYK_POST_W*LIFT-1:0] dec_rd_post_a,
    input wire [`NYK_POST_W*LIFT-1:0] dec_rd_post_b,

    // Q STORE WRITE
    output wire                    q_write_valid,
    output wire                    q_write_lane,
    output wire [     QADDR_W-1:0] q_write_address,
    output wire [QWORD_W*LIFT-1:0] q_write_data,
    output reg  [QWORD_W*LIFT-1:0] q_previous_data,

    // ROW READY FOR WRITE-BACK
    output wire               ready_valid,
    output wire               ready_lane,
    output wire [ENTRY_W-1:0] ready_entry,

    // ROW MERGING ITS LAST PAIR
    output wire                    merge_valid,
    output wire                    merge_lane,
    output wire [     ENTRY_W-1:0] merge_entry,
    output wire [WBMSG_W*LIFT-1:0] merge_wb_message,

    // ROW RESULT
    output wire                    result_valid,
    output wire                    result_lane,
    output wire [     ENTRY_W-1:0] result_entry,
    output wire [WBMSG_W*LIFT-1:0] result_wb_message
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam SLOT_W = `NYK_SLOT_W;
  localparam ROW_W = `NYK_ROW_W;
  localparam PAIR_W = `NYK_PAIR_W;
  localparam ROWS = `NYK_BASE_ROWS;
  localparam POST_W = `NYK_POST_W;
  localparam STORE_DEPTH = `NYK_SLOTS * ROWS;
  localparam STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam [STORE_ADDR_W-1:0] STORE_STRIDE = ROWS;
  localparam FLAGS = BUFFERS * ROWS;
  localparam FLAG_W = $clog2(FLAGS);
  localparam [FLAG_W-1:0] FLAG_STRIDE = ROWS;
  localparam SPLIT = (LIFT_W + 1) / 2;

  // PIPELINE
  // Stage n holds the pair issued n cycles earlier. Read data arrive in stage 2,
  // the shifters finish in stage 3, Q is formed in stage 4 and merged in stage 5.
  reg                        valid_reg                                   [1:6];
  reg     [        ID_W-1:0] buffer_reg                                  [1:6];
  reg     [      SLOT_W-1:0] slot_reg                                    [1:6];
  reg     [       ROW_W-1:0] row_reg                                     [1:6];
  reg     [      PAIR_W-1:0] pair_reg                                    [1:5];
  reg                        first_reg                                   [1:5];
  reg                        last_reg                                    [1:5];
  reg                        lane_reg                                    [1:6];
  reg     [     ENTRY_W-1:0] entry_reg                                   [1:6];
  reg     [     QADDR_W-1:0] q_address_reg                               [1:5];
  reg                        used_a_reg                                  [1:4];
  reg                        used_b_reg                                  [1:4];
  reg     [      LIFT_W-1:0] amount_a_reg                                [1:2];
  reg     [      LIFT_W-1:0] amount_b_reg                                [1:2];
  reg                        message_valid_reg;

  // Shifts and rotations are below LIFT, so the rotation amount is the low
  // LIFT_W bits of their difference.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`NYK_SHIFT_W-1:0] amount_a = issue_shift_a - issue_rotation_a;
  wire    [`NYK_SHIFT_W-1:0] amount_b = issue_shift_b - issue_rotation_b;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                    n;

  always @(posedge clk) begin
    if (rst) begin
      for (n = 1; n <= 6; n = n + 1) valid_reg[n] <= 1'b0;
    end else begin
      valid_reg[1] <= issue_valid;
      for (n = 2; n <= 5; n = n + 1) valid_reg[n] <= valid_reg[n-1];
      valid_reg[6] <= valid_reg[5] & last_reg[5];
    end
  end

  always @(posedge clk) begin
    buffer_reg[1]    <= issue_buffer;
    slot_reg[1]      <= issue_slot;
    row_reg[1]       <= issue_row;
    pair_reg[1]      <= issue_pair;
    first_reg[1]     <= issue_first;
    last_reg[1]      <= issue_last;
    lane_reg[1]      <= issue_lane;
    entry_reg[1]     <= issue_entry;
    q_address_reg[1] <= issue_q_address;
    used_a_reg[1]    <= issue_used_a;
    used_b_reg[1]    <= issue_used_b;
    amount_a_reg[1]  <= amount_a[LIFT_W-1:0];
    amount_b_reg[1]  <= amount_b[LIFT_W-1:0];
    amount_a_reg[2]  <= amount_a_reg[1];
    amount_b_reg[2]  <= amount_b_reg[1];
    for (n = 2; n <= 6; n = n + 1) begin
      buffer_reg[n] <= buffer_reg[n-1];
      slot_reg[n]   <= slot_reg[n-1];
      row_reg[n]    <= row_reg[n-1];
      lane_reg[n]   <= lane_reg[n-1];
      entry_reg[n]  <= entry_reg[n-1];
    end
    for (n = 2; n <= 5; n = n + 1) begin
      pair_reg[n]      <= pair_reg[n-1];
      first_reg[n]     <= first_reg[n-1];
      last_reg[n]      <= last_reg[n-1];
      q_address_reg[n] <= q_address_reg[n-1];
    end
    for (n = 2; n <= 4; n = n + 1) begin
      used_a_reg[n] <= used_a_reg[n-1];
      used_b_reg[n] <= used_b_reg[n-1];
    end
  end

  // SHIFTERS
  wire [POST_W*LIFT-1:0] shifted_a;
  wire [POST_W*LIFT-1:0] shifted_b;

  nyk_dec_shifter #(
      .LIFT    (LIFT),
      .LANE_W  (POST_W),
      .AMOUNT_W(LIFT_W),
      .SPLIT   (SPLIT)
  ) u_shifter_a (
      .clk     (clk),
      .amount  (amount_a_reg[2]),
      .data_in (dec_rd_post_a),
      .data_out(shifted_a)
  );

  nyk_dec_shifter #(
      .LIFT    (LIFT),
      .LANE_W  (POST_W),
      .AMOUNT_W(LIFT_W),
      .SPLIT   (SPLIT)
  ) u_shifter_b (
      .clk     (clk),
      .amount  (amount_b_reg[2]),
      .data_in (dec_rd_post_b),
      .data_out(shifted_b)
  );

  // MESSAGE STORE
  // One word a decode slot and row. A row is read once, in stage 2 of its
  // first pair, and the read data stay on the port for the rest of the row.
  // A per-buffer flag stands for the zero messages of a frame's first
  // iteration, so the store is never cleared.
  reg [FLAGS-1:0] message_valid_flags_reg;
  wire [MSG_W*LIFT-1:0] message_read_data;
  wire [MSG_W*LIFT-1:0] message_write_data;

  function [STORE_ADDR_W-1:0] store_address;
    input [SLOT_W-1:0] slot;
    input [ROW_W-1:0] row;
    begin
      store_address = {{(STORE_ADDR_W - SLOT_W) {1'b0}}, slot} * STORE_STRIDE +
          {{(STORE_ADDR_W - ROW_W) {1'b0}}, row};
    end
  endfunction

  nyk_ram_1r1w #(
      .WIDTH (MSG_W * LIFT),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W)
  ) u_message_store (
      .clk      (clk),
      .rd_enable(valid_reg[2] & first_reg[2]),
      .rd_addr  (store_address(slot_reg[2], row_reg[2])),
      .rd_data  (message_read_data),
      .wr_enable(valid_reg[6]),
      .wr_addr  (store_address(slot_reg[6], row_reg[6])),
      .wr_data  (message_write_data)
  );

  function [FLAG_W-1:0] flag_index;
    input [ID_W-1:0] buffer;
    input [ROW_W-1:0] row;
    begin
      flag_index = {{(FLAG_W - ID_W) {1'b0}}, buffer} * FLAG_STRIDE +
          {{(FLAG_W - ROW_W) {1'b0}}, row};
    end
  endfunction

  function row_flag;
    input [FLAGS-1:0] flags;
    input [ID_W-1:0] buffer;
    input [ROW_W-1:0] row;
    integer buffer_index;
    integer row_index;
    begin
      row_flag = 1'b0;
      for (buffer_index = 0; buffer_index < BUFFERS; buffer_index = buffer_index + 1) begin
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          if (buffer == buffer_index[ID_W-1:0] && row == row_index[ROW_W-1:0])
            row_flag = flags[buffer_index*ROWS+row_index];
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      message_valid_flags_reg <= {FLAGS{1'b0}};
    end else begin
      for (n = 0; n < BUFFERS; n = n + 1) begin
        if (decode_start[n]) message_valid_flags_reg[n*ROWS+:ROWS] <= {ROWS{1'b0}};
      end
      if (valid_reg[6]) message_valid_flags_reg[flag_index(buffer_reg[6], row_reg[6])] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    message_valid_reg <= row_flag(message_valid_flags_reg, buffer_reg[2], row_reg[2]);
  end

  // CHECK-NODE LANES
  wire [QWORD_W*LIFT-1:0] q_words;

  genvar i;
  generate
    for (i = 0; i < LIFT; i = i + 1) begin : g_lane
      nyk_dec_cnu #(
          .MSG_W  (MSG_W),
          .WBMSG_W(WBMSG_W),
          .QWORD_W(QWORD_W)
      ) u_cnu (
          .clk                 (clk),
          .stage3_pair         (pair_reg[3]),
          .stage3_message_valid(message_valid_reg),
          .stage3_message      (message_read_data[i*MSG_W+:MSG_W]),
          .stage3_post_a       (shifted_a[i*POST_W+:POST_W]),
          .stage3_post_b       (shifted_b[i*POST_W+:POST_W]),
          .stage4_used_a       (used_a_reg[4]),
          .stage4_used_b       (used_b_reg[4]),
          .stage5_merge        (valid_reg[5]),
          .stage5_first        (first_reg[5]),
          .stage5_pair         (pair_reg[5]),
          .stage5_q_word       (q_words[i*QWORD_W+:QWORD_W]),
          .merge_wb_message    (merge_wb_message[i*WBMSG_W+:WBMSG_W]),
          .result_wb_message   (result_wb_message[i*WBMSG_W+:WBMSG_W]),
          .result_message      (message_write_data[i*MSG_W+:MSG_W])
      );
    end
  endgenerate

  // OUTPUTS
  assign q_write_valid = valid_reg[5];
  assign q_write_lane = lane_reg[5];
  assign q_write_address = q_address_reg[5];
  assign q_write_data = q_words;

  // A lane that reads a Q word in the cycle it is written takes this copy,
  // because the Q store returns the old word then.
  always @(posedge clk) begin
    if (valid_reg[5]) q_previous_data <= q_words;
  end

  // A row is handed to its lane in stage 3 of its last pair, so that its first
  // write-back lands 7 cycles after that pair's issue.
  assign ready_valid  = valid_reg[3] & last_reg[3];
  assign ready_lane   = lane_reg[3];
  assign ready_entry  = entry_reg[3];

  assign merge_valid  = valid_reg[5] & last_reg[5];
  assign merge_lane   = lane_reg[5];
  assign merge_entry  = entry_reg[5];

  assign result_valid = valid_reg[6];
  assign result_lane  = lane_reg[6];
  assign result_entry = entry_reg[6];

endmodule
