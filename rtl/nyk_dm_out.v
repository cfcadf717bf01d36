// Receive output unit that holds each frame's results and sends its packet at the fixed time.
`include "nyk_defs.vh"

module nyk_dm_out #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    // FRAMES FROM THE DEFRAMER
    input  wire                            store_valid,
    input  wire                            store_buffer,
    input  wire [    `NYK_DM_WEIGHT_W-1:0] store_weight,
    input  wire                            abort_valid,
    input  wire                            abort_buffer,
    input  wire [     `NYK_DM_BLOCK_W-1:0] abort_blocks,
    input  wire                            frame_valid,
    input  wire [    `NYK_DM_WEIGHT_W-1:0] frame_weight,
    input  wire                            frame_change,
    input  wire                            frame_uncorrectable,
    input  wire [         `NYK_RATE_W-1:0] frame_rate,
    input  wire                            frame_buffer,
    output wire                            raw_read_enable,
    output wire                            raw_read_buffer,
    output wire [$clog2(3 * LIFT / 8)-1:0] raw_read_addr,
    input  wire [         `NYK_INFO_W-1:0] raw_read_data,
    output wire                            buffer_free,
    output wire                            buffer_index,

    // DEMATCHER RESULTS
    input wire              result_valid,
    input wire [LIFT/2-1:0] result_data,
    input wire              result_weight_error,

    // CLIENT STREAM
    output wire [   `NYK_INFO_W-1:0] m_data_tdata,
    output wire                      m_data_tvalid,
    output wire                      m_data_tlast,
    output wire [`NYK_DM_USER_W-1:0] m_data_tuser,

    // COUNTERS
    output wire                       rx_packet_done,
    output wire                       rx_packet_shaped,
    output wire                       rx_packet_bad,
    output wire [`NYK_DM_BLOCK_W-1:0] rx_packet_weight_errors
);

  localparam INFO_W = `NYK_INFO_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam SIZE_W = `NYK_DM_SIZE_W;
  localparam BLOCK_W = `NYK_DM_BLOCK_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam USER_W = `NYK_DM_USER_W;
  localparam VALID_W = `NYK_DM_VALID_W;
  localparam FRAME_BEATS = 3 * LIFT / 8;
  localparam BEAT_W = $clog2(FRAME_BEATS);
  localparam BLOCK_BEATS = 7 * LIFT / 32;
  localparam RAW_BEATS = 5 * LIFT / 32;  // 10Z raw bits after the blocks
  localparam WORDS = 7 * LIFT / 32;
  localparam INDEX_W = $clog2(WORDS + 1);
  localparam PRODUCT_W = SIZE_W + 5;  // 28 k
  localparam COUNT_W = 7;  // beats and items of a packet, up to 96
  localparam AGE_W = 9;
  localparam GROUPS = 4;  // result groups in flight, two held frames and two aborted
  localparam GROUP_W = 2;
  // Items leave the sequencer four cycles before their beat is on the port,
  // and the sequencer starts one cycle after the age matches.
  localparam START_LEAD = `NYK_DM_RX_LATENCY - 4;
  localparam [BLOCK_W-1:0] FULL_BLOCKS = `NYK_DM_BLOCKS;
  localparam [BEAT_W-1:0] RAW_START = BLOCK_BEATS[BEAT_W-1:0];
  localparam [COUNT_W-1:0] SHAPED_RAW = RAW_BEATS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] UNSHAPED_RAW = FRAME_BEATS[COUNT_W-1:0];
  localparam [AGE_W-1:0] START_BASE = START_LEAD[AGE_W-1:0];
  localparam [VALID_W-1:0] FULL_BEAT = INFO_W[VALID_W-1:0];
  localparam [AGE_W-1:0] AGE_AT_FRAME = 2;  // frame_valid is the cycle after the last beat

  integer b;

  // SLOT SETUP
  wire [SIZE_W-1:0] store_size;

  nyk_dm_size_table #(
      .LIFT(LIFT)
  ) u_size_table (
      .weight(store_weight),
      .size  (store_size)
  );

  reg [   SIZE_W-1:0] size_reg          [0:1];
  reg [  BLOCK_W-1:0] errors_reg        [0:1];
  reg [          1:0] waiting_reg;
  reg [    AGE_W-1:0] age_reg           [0:1];
  reg [          1:0] shaped_reg;
  reg [          1:0] change_reg;
  reg [          1:0] uncorrectable_reg;
  reg [   RATE_W-1:0] rate_reg          [0:1];
  reg [   INFO_W-1:0] tail_reg          [0:1];
  reg [PRODUCT_W-1:0] product_reg       [0:1];
  reg [  COUNT_W-1:0] raw_end_reg       [0:1];
  reg [  COUNT_W-1:0] beats_reg         [0:1];
  reg [    AGE_W-1:0] start_reg         [0:1];

  // Packet shape, settled a few cycles after the frame's first beat
  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      product_reg[b] <= {size_reg[b], 4'd0} + {1'b0, size_reg[b], 3'd0} + {2'd0, size_reg[b], 2'd0};
      raw_end_reg[b] <= {1'b0, product_reg[b][PRODUCT_W-1:6]} +
          (shaped_reg[b] ? SHAPED_RAW : UNSHAPED_RAW);
      beats_reg[b] <= raw_end_reg[b] + {{(COUNT_W - 1) {1'b0}}, product_reg[b][5:0] != 6'd0};
      start_reg[b] <= START_BASE - {{(AGE_W - COUNT_W) {1'b0}}, beats_reg[b]};
    end
  end

  // RESULT GROUPS
  // The results of the shaped frames arrive in frame order, and each such
  // frame has a group here, oldest first. A frame with a framing error gives
  // its buffer back at once, so its group can outlive it and more groups
  // than buffers can be in flight. Only the newest group can still be open,
  // because frames on s_info do not overlap.
  reg [GROUP_W-1:0] group_head_reg;
  reg [GROUP_W:0] group_count_reg;
  reg [GROUPS-1:0] group_slot_reg;
  reg [GROUPS-1:0] group_open_reg;
  reg [GROUPS-1:0] group_aborted_reg;
  reg [SIZE_W-1:0] group_size_reg[0:GROUPS-1];
  reg [BLOCK_W-1:0] group_expected_reg[0:GROUPS-1];
  reg [BLOCK_W-1:0] consumed_reg;

  wire [GROUP_W-1:0] group_tail = group_head_reg + group_count_reg[GROUP_W-1:0];
  wire [GROUP_W-1:0] group_newest = group_tail - 1'b1;
  wire head_valid = group_count_reg != {(GROUP_W + 1) {1'b0}};
  wire head = group_slot_reg[group_head_reg];
  wire head_aborted = group_aborted_reg[group_head_reg];
  wire [  BLOCK_W-1:0] head_expected = head_aborted ? group_expected_reg[group_head_reg] :
      FULL_BLOCKS;
  wire [BLOCK_W-1:0] consumed_next = consumed_reg + 1'b1;
  wire take_result = result_valid & head_valid;
  wire result_last = consumed_next == head_expected;
  wire head_empty = ~result_valid & head_valid & head_aborted & (consumed_reg == head_expected);
  wire pop = (take_result & result_last) | head_empty;
  wire push = store_valid & (store_weight != {WEIGHT_W{1'b0}}) & ~group_count_reg[GROUP_W];
  // A frame that ends at its first beat is stored and aborted in one cycle
  wire [GROUP_W-1:0] abort_entry = push ? group_tail : group_newest;
  wire abort_open = push ? store_buffer == abort_buffer :
      head_valid & group_open_reg[group_newest] & (group_slot_reg[group_newest] == abort_buffer);

  always @(posedge clk) begin
    if (rst) begin
      group_head_reg    <= {GROUP_W{1'b0}};
      group_count_reg   <= {(GROUP_W + 1) {1'b0}};
      group_open_reg    <= {GROUPS{1'b0}};
      group_aborted_reg <= {GROUPS{1'b0}};
      consumed_reg      <= {BLOCK_W{1'b0}};
    end else begin
      if (pop) consumed_reg <= {BLOCK_W{1'b0}};
      else if (take_result) consumed_reg <= consumed_next;
      if (pop) group_head_reg <= group_head_reg + 1'b1;
      group_count_reg <= group_count_reg + push - pop;
      if (push) begin
        group_open_reg[group_tail]    <= 1'b1;
        group_aborted_reg[group_tail] <= 1'b0;
      end
      if (frame_valid && head_valid) group_open_reg[group_newest] <= 1'b0;
      if (abort_valid && abort_open) begin
        group_open_reg[abort_entry]    <= 1'b0;
        group_aborted_reg[abort_entry] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      group_slot_reg[group_tail] <= store_buffer;
      group_size_reg[group_tail] <= store_size;
    end
    if (abort_valid) group_expected_reg[abort_entry] <= abort_blocks;
  end

  // SLOT STATE
  // Packets never overlap: frames that end well are at least 24Z/64 beats
  // apart, and no packet is longer. A packet can start in the cycle of the
  // previous packet's last item.
  reg  send_active_reg;
  reg  send_slot_reg;
  reg  start_valid;
  reg  start_slot;
  wire start_taken;

  always @(*) begin
    start_valid = 1'b0;
    start_slot  = 1'b0;
    for (b = 1; b >= 0; b = b - 1) begin
      if (waiting_reg[b] && age_reg[b] >= start_reg[b]) begin
        start_valid = 1'b1;
        start_slot  = b[0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      waiting_reg <= 2'b00;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (frame_valid && frame_buffer == b[0]) waiting_reg[b] <= 1'b1;
        if (start_taken && start_slot == b[0]) waiting_reg[b] <= 1'b0;
      end
    end
  end

  // Results of a group already aborted can arrive after its buffer has been
  // given to the next frame, and are not counted there.
  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (store_valid && store_buffer == b[0]) begin
        size_reg[b]   <= store_size;
        errors_reg[b] <= {BLOCK_W{1'b0}};
        shaped_reg[b] <= store_weight != {WEIGHT_W{1'b0}};
      end else if (take_result && result_weight_error && !head_aborted && head == b[0]) begin
        errors_reg[b] <= errors_reg[b] + 1'b1;
      end
      if (frame_valid && frame_buffer == b[0]) begin
        shaped_reg[b]        <= frame_weight != {WEIGHT_W{1'b0}};
        change_reg[b]        <= frame_change;
        uncorrectable_reg[b] <= frame_uncorrectable;
        rate_reg[b]          <= frame_rate;
        age_reg[b]           <= AGE_AT_FRAME;
      end else if (age_reg[b] != {AGE_W{1'b1}}) begin
        age_reg[b] <= age_reg[b] + 1'b1;
      end
    end
  end

  // PACKER AND WORD STORE
  wire               even_write_enable;
  wire [INDEX_W-1:0] even_write_addr;
  wire [ INFO_W-1:0] even_write_data;
  wire               odd_write_enable;
  wire [INDEX_W-1:0] odd_write_addr;
  wire [ INFO_W-1:0] odd_write_data;
  wire               tail_valid;
  wire               tail_slot;
  wire [ INFO_W-1:0] tail_data;
  wire               even_read_enable;
  wire               odd_read_enable;
  wire [INDEX_W-1:0] word_read_addr;
  wire [ INFO_W-1:0] even_read_data;
  wire [ INFO_W-1:0] odd_read_data;

  nyk_dm_out_pack #(
      .LIFT(LIFT)
  ) u_pack (
      .clk              (clk),
      .rst              (rst),
      .result_valid     (take_result),
      .result_data      (result_data),
      .result_size      (group_size_reg[group_head_reg]),
      .result_slot      (head),
      .result_last      (result_last),
      .group_clear      (head_empty),
      .even_write_enable(even_write_enable),
      .even_write_addr  (even_write_addr),
      .even_write_data  (even_write_data),
      .odd_write_enable (odd_write_enable),
      .odd_write_addr   (odd_write_addr),
      .odd_write_data   (odd_write_data),
      .tail_valid       (tail_valid),
      .tail_slot        (tail_slot),
      .tail_data        (tail_data)
  );

  always @(posedge clk) begin
    if (tail_valid) tail_reg[tail_slot] <= tail_data;
  end

  nyk_ram_1r1w #(
      .WIDTH (INFO_W),
      .DEPTH (1 << INDEX_W),
      .ADDR_W(INDEX_W)
  ) u_even_words (
      .clk      (clk),
      .rd_enable(even_read_enable),
      .rd_addr  (word_read_addr),
      .rd_data  (even_read_data),
      .wr_enable(even_write_enable),
      .wr_addr  (even_write_addr),
      .wr_data  (even_write_data)
  );

  nyk_ram_1r1w #(
      .WIDTH (INFO_W),
      .DEPTH (1 << INDEX_W),
      .ADDR_W(INDEX_W)
  ) u_odd_words (
      .clk      (clk),
      .rd_enable(odd_read_enable),
      .rd_addr  (word_read_addr),
      .rd_data  (odd_read_data),
      .wr_enable(odd_write_enable),
      .wr_addr  (odd_write_addr),
      .wr_data  (odd_write_data)
  );

  // SEQUENCER
  // One item a cycle: the packed words, then the raw beats shifted up by the
  // part word r = 28k mod 64, then one last beat with the carry when r > 0.
  // The next packet can start while the last items of one are still in the
  // gearbox, so every stage after the read takes its settings from the slot
  // that travels with the item.
  reg  [COUNT_W-1:0] item_reg;
  reg  [COUNT_W-1:0] words_end_reg;
  reg  [COUNT_W-1:0] raw_stop_reg;
  reg  [COUNT_W-1:0] last_item_reg;
  reg  [ BEAT_W-1:0] raw_addr_reg;

  wire               item_word = item_reg < words_end_reg;
  wire               item_raw = ~item_word & (item_reg < raw_stop_reg);
  wire               item_first_raw = item_raw & (item_reg == words_end_reg);
  wire               item_last = item_reg == last_item_reg;

  assign start_taken = start_valid & (~send_active_reg | item_last);

  always @(posedge clk) begin
    if (rst) begin
      send_active_reg <= 1'b0;
      send_slot_reg   <= 1'b0;
    end else if (start_taken) begin
      send_active_reg <= 1'b1;
      send_slot_reg   <= start_slot;
    end else if (send_active_reg & item_last) begin
      send_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_taken) begin
      item_reg      <= {COUNT_W{1'b0}};
      words_end_reg <= {1'b0, product_reg[start_slot][PRODUCT_W-1:6]};
      raw_stop_reg  <= raw_end_reg[start_slot];
      last_item_reg <= beats_reg[start_slot] - 1'b1;
      raw_addr_reg  <= shaped_reg[start_slot] ? RAW_START : {BEAT_W{1'b0}};
    end else if (send_active_reg) begin
      item_reg <= item_reg + 1'b1;
      if (item_raw) raw_addr_reg <= raw_addr_reg + 1'b1;
    end
  end

  assign even_read_enable = send_active_reg & item_word & ~item_reg[0];
  assign odd_read_enable  = send_active_reg & item_word & item_reg[0];
  assign word_read_addr   = {send_slot_reg, item_reg[INDEX_W-1:1]};
  assign raw_read_enable  = send_active_reg & item_raw;
  assign raw_read_buffer  = send_slot_reg;
  assign raw_read_addr    = raw_addr_reg;

  // GEARBOX
  // The shift by r is split over two stages, eight bits and then one bit
  // at a time, and the carry of each raw beat fills the next.
  reg [         2:0] line_valid_reg;
  reg [         2:0] line_word_reg;
  reg [         2:0] line_raw_reg;
  reg [         2:0] line_first_reg;
  reg [         2:0] line_last_reg;
  reg [         2:0] line_slot_reg;
  reg                line_odd_reg;
  reg [2*INFO_W-1:0] coarse_reg;
  reg [2*INFO_W-1:0] fine_reg;
  reg [  INFO_W-1:0] carry_reg;
  reg [         2:0] fine_shift_reg;

  always @(posedge clk) begin
    if (rst) line_valid_reg <= 3'b000;
    else line_valid_reg <= {line_valid_reg[1:0], send_active_reg};
  end

  always @(posedge clk) begin
    line_word_reg  <= {line_word_reg[1:0], item_word};
    line_raw_reg   <= {line_raw_reg[1:0], item_raw};
    line_first_reg <= {line_first_reg[1:0], item_first_raw};
    line_last_reg  <= {line_last_reg[1:0], item_last};
    line_slot_reg  <= {line_slot_reg[1:0], send_slot_reg};
    line_odd_reg   <= item_reg[0];
  end

  wire [INFO_W-1:0] line_word = line_odd_reg ? odd_read_data : even_read_data;
  wire [INFO_W-1:0] line_data = line_word_reg[0] ? line_word :
      line_raw_reg[0] ? raw_read_data : {INFO_W{1'b0}};
  wire [5:0] line_shift = line_raw_reg[0] ? product_reg[line_slot_reg[0]][5:0] : 6'd0;

  always @(posedge clk) begin
    coarse_reg     <= {{INFO_W{1'b0}}, line_data} << {line_shift[5:3], 3'd0};
    fine_shift_reg <= line_shift[2:0];
    fine_reg       <= coarse_reg << fine_shift_reg;
  end

  wire beat_slot = line_slot_reg[2];
  wire [INFO_W-1:0] first_carry = shaped_reg[beat_slot] ? tail_reg[beat_slot] : {INFO_W{1'b0}};
  wire [INFO_W-1:0] beat_carry = line_first_reg[2] ? first_carry : carry_reg;
  wire [INFO_W-1:0] beat_data = line_word_reg[2] ? fine_reg[INFO_W-1:0] :
      line_raw_reg[2] ? fine_reg[INFO_W-1:0] | beat_carry : carry_reg;
  wire beat_valid = line_valid_reg[2];
  wire beat_last = beat_valid & line_last_reg[2];

  always @(posedge clk) begin
    if (line_raw_reg[2]) carry_reg <= fine_reg[2*INFO_W-1:INFO_W];
  end

  // OUTPUT REGISTERS
  reg [INFO_W-1:0] tdata_reg;
  reg tvalid_reg;
  reg tlast_reg;
  reg [USER_W-1:0] tuser_reg;
  reg done_reg;
  reg shaped_out_reg;
  reg bad_out_reg;
  reg [BLOCK_W-1:0] errors_out_reg;
  reg free_reg;
  reg free_index_reg;
  // The weight errors are read at each beat, and a result taken in the
  // cycle of the first beat's flags still counts, to give the frame's last
  // result as much time as the first beat allows.
  wire [BLOCK_W-1:0] beat_errors = errors_reg[beat_slot];
  wire late_error = take_result & result_weight_error & ~head_aborted & (head == beat_slot);
  wire beat_error = (beat_errors != {BLOCK_W{1'b0}}) | late_error;
  wire beat_bad = uncorrectable_reg[beat_slot] | beat_error | change_reg[beat_slot];
  wire [5:0] beat_remainder = product_reg[beat_slot][5:0];
  wire [VALID_W-1:0] last_bits = beat_remainder == 6'd0 ? FULL_BEAT : {1'b0, beat_remainder};
  wire [VALID_W-1:0] beat_bits = line_last_reg[2] ? last_bits : FULL_BEAT;
  wire [USER_W-1:0] beat_user = {
    beat_bits,
    rate_reg[beat_slot],
    beat_bad,
    change_reg[beat_slot],
    beat_error,
    uncorrectable_reg[beat_slot]
  };

  always @(posedge clk) begin
    if (rst) begin
      tdata_reg      <= {INFO_W{1'b0}};
      tvalid_reg     <= 1'b0;
      tlast_reg      <= 1'b0;
      tuser_reg      <= {USER_W{1'b0}};
      done_reg       <= 1'b0;
      shaped_out_reg <= 1'b0;
      bad_out_reg    <= 1'b0;
      errors_out_reg <= {BLOCK_W{1'b0}};
      free_reg       <= 1'b0;
      free_index_reg <= 1'b0;
    end else begin
      tvalid_reg     <= beat_valid;
      tlast_reg      <= beat_last;
      tdata_reg      <= beat_valid ? beat_data : {INFO_W{1'b0}};
      tuser_reg      <= beat_valid ? beat_user : {USER_W{1'b0}};
      done_reg       <= beat_last;
      shaped_out_reg <= beat_last & shaped_reg[beat_slot];
      bad_out_reg    <= beat_last & beat_bad;
      errors_out_reg <= beat_last ? beat_errors : {BLOCK_W{1'b0}};
      free_reg       <= beat_last;
      free_index_reg <= beat_slot;
    end
  end

  // The stream and the pulses are held low in the first cycle of a reset too
  assign m_data_tdata            = tdata_reg & {INFO_W{~rst}};
  assign m_data_tvalid           = tvalid_reg & ~rst;
  assign m_data_tlast            = tlast_reg & ~rst;
  assign m_data_tuser            = tuser_reg & {USER_W{~rst}};
  assign rx_packet_done          = done_reg & ~rst;
  assign rx_packet_shaped        = shaped_out_reg & ~rst;
  assign rx_packet_bad           = bad_out_reg & ~rst;
  assign rx_packet_weight_errors = errors_out_reg & {BLOCK_W{~rst}};
  assign buffer_free             = free_reg & ~rst;
  assign buffer_index            = free_index_reg & ~rst;

endmodule
