// Receive deframer that stores the codec's frames and hands their blocks to the dematcher.
`include "nyk_defs.vh"

module nyk_dm_deframe #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    // CODEC INFORMATION STREAM
    input wire [ `NYK_INFO_W-1:0] s_info_tdata,
    input wire                    s_info_tvalid,
    input wire                    s_info_tlast,
    // The iteration count (7:4) is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NYK_TUSER_W-1:0] s_info_tuser,
    /* verilator lint_on UNUSEDSIGNAL */

    // SETTINGS
    input wire                        rx_enable,
    input wire [`NYK_DM_WEIGHT_W-1:0] rx_weight,
    input wire [ `NYK_DM_GUARD_W-1:0] rx_guard,

    // BLOCKS TO THE DEMATCHER
    output wire                        block_valid,
    output wire [          LIFT/2-1:0] block_data,
    output wire [`NYK_DM_WEIGHT_W-1:0] block_weight,

    // FRAMES TO THE OUTPUT
    output wire                            store_valid,
    output wire                            store_buffer,
    output wire [    `NYK_DM_WEIGHT_W-1:0] store_weight,
    output wire                            abort_valid,
    output wire                            abort_buffer,
    output wire [     `NYK_DM_BLOCK_W-1:0] abort_blocks,
    output wire                            frame_valid,
    output wire [    `NYK_DM_WEIGHT_W-1:0] frame_weight,
    output wire                            frame_change,
    output wire                            frame_uncorrectable,
    output wire [         `NYK_RATE_W-1:0] frame_rate,
    output wire                            frame_buffer,
    input  wire                            raw_read_enable,
    input  wire                            raw_read_buffer,
    input  wire [$clog2(3 * LIFT / 8)-1:0] raw_read_addr,
    output wire [         `NYK_INFO_W-1:0] raw_read_data,
    input  wire                            buffer_free,
    input  wire                            buffer_index,

    // STATUS AND EVENTS
    output wire                        rx_framing_error,
    output wire                        rx_frame_begin,
    output wire [`NYK_DM_WEIGHT_W-1:0] rx_begin_weight,
    output wire                        rx_busy
);

  localparam N = LIFT / 2;
  localparam INFO_W = `NYK_INFO_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam GUARD_W = `NYK_DM_GUARD_W;
  localparam BLOCK_W = `NYK_DM_BLOCK_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam FRAME_BEATS = 3 * LIFT / 8;
  localparam BEAT_W = $clog2(FRAME_BEATS);
  localparam BLOCK_BEATS = 7 * LIFT / 32;  // beats that hold the 28 blocks
  localparam [BEAT_W-1:0] LAST_BEAT = FRAME_BEATS[BEAT_W-1:0] - 1'b1;
  localparam [BEAT_W-1:0] BLOCK_END = BLOCK_BEATS[BEAT_W-1:0];

  // BEAT DECODE
  reg in_frame_reg;
  reg discard_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg enabled_reg;
  reg stored_reg;
  reg buffer_reg;
  reg [WEIGHT_W-1:0] weight_reg;
  reg change_reg;
  reg [1:0] held_reg;
  reg [1:0] pending_reg;
  reg [BLOCK_W-1:0] blocks_reg;

  wire live_beat = s_info_tvalid & ~rst & ~discard_reg;
  wire idle_cycle = ~s_info_tvalid & ~rst;
  wire first_beat = live_beat & ~in_frame_reg;
  wire [BEAT_W-1:0] beat_index = in_frame_reg ? beat_reg : {BEAT_W{1'b0}};
  wire at_last_beat = beat_index == LAST_BEAT;
  wire ends_good = live_beat & at_last_beat & s_info_tlast;
  wire ends_early = live_beat & ~at_last_beat & s_info_tlast;
  wire ends_missing = live_beat & at_last_beat & ~s_info_tlast;
  wire ends_gap = idle_cycle & in_frame_reg;
  wire ends_error = ends_early | ends_missing | ends_gap;
  wire frame_end = ends_good | ends_error;

  // Both buffers can only be held when frames come closer than the codec's
  // release rule allows. Such a frame is dropped as a framing error.
  wire buffer_open = ~(held_reg[0] & held_reg[1]);
  wire buffer_pick = held_reg[0];

  wire frame_enabled = in_frame_reg ? enabled_reg : rx_enable;
  wire frame_stored = in_frame_reg ? stored_reg : rx_enable & buffer_open;
  wire frame_buffer_now = in_frame_reg ? buffer_reg : buffer_pick;
  wire [WEIGHT_W-1:0] frame_weight_now = in_frame_reg ? weight_reg : rx_weight;

  wire stored_beat = live_beat & frame_stored;
  wire block_beat = stored_beat & (frame_weight_now != {WEIGHT_W{1'b0}}) & (beat_index < BLOCK_END);

  // COMPOSITION GUARD
  reg seen_reg;
  reg [WEIGHT_W-1:0] previous_reg;
  reg [GUARD_W-1:0] guard_left_reg;
  wire weight_differs = seen_reg & (rx_weight != previous_reg);
  wire                guard_active = weight_differs ? rx_guard != {GUARD_W{1'b0}} :
      guard_left_reg != {GUARD_W{1'b0}};
  wire [GUARD_W-1:0] guard_base = weight_differs ? rx_guard : guard_left_reg;

  always @(posedge clk) begin
    if (rst) begin
      seen_reg       <= 1'b0;
      previous_reg   <= {WEIGHT_W{1'b0}};
      guard_left_reg <= {GUARD_W{1'b0}};
      change_reg     <= 1'b0;
    end else if (first_beat & rx_enable) begin
      seen_reg       <= 1'b1;
      previous_reg   <= rx_weight;
      guard_left_reg <= guard_active ? guard_base - 1'b1 : {GUARD_W{1'b0}};
      change_reg     <= guard_active;
    end
  end

  // FRAME STATE
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      discard_reg  <= 1'b0;
      beat_reg     <= {BEAT_W{1'b0}};
      enabled_reg  <= 1'b0;
      stored_reg   <= 1'b0;
      buffer_reg   <= 1'b0;
      weight_reg   <= {WEIGHT_W{1'b0}};
    end else begin
      // The codec never pauses inside a frame, so a cycle without a beat
      // ends a frame or a discard, and the next beat begins a frame.
      if (discard_reg & (s_info_tlast | ~s_info_tvalid)) discard_reg <= 1'b0;
      if (ends_gap) in_frame_reg <= 1'b0;
      if (live_beat) begin
        in_frame_reg <= ~frame_end;
        discard_reg  <= ends_missing;
        beat_reg     <= beat_index + 1'b1;
      end
      if (first_beat) begin
        enabled_reg <= rx_enable;
        stored_reg  <= rx_enable & buffer_open;
        buffer_reg  <= buffer_pick;
        weight_reg  <= rx_weight;
      end
    end
  end

  // BUFFERS
  // A buffer is held from its frame's first beat to its packet's last beat,
  // or to the beat or gap that ends it with a framing error. Pending marks a
  // frame that ended well and whose packet is still to leave.
  reg  busy_reg;
  wire take_buffer = first_beat & rx_enable & buffer_open;

  always @(posedge clk) begin
    if (rst) begin
      held_reg    <= 2'b00;
      pending_reg <= 2'b00;
      busy_reg    <= 1'b0;
    end else begin
      if (buffer_free) begin
        held_reg[buffer_index]    <= 1'b0;
        pending_reg[buffer_index] <= 1'b0;
      end
      if (take_buffer) held_reg[buffer_pick] <= 1'b1;
      if (frame_stored & ends_error) held_reg[frame_buffer_now] <= 1'b0;
      if (ends_good & frame_stored) pending_reg[frame_buffer_now] <= 1'b1;
      if ((live_beat | ends_gap) & frame_enabled) busy_reg <= ~frame_end;
    end
  end

  assign rx_busy = (busy_reg | (|pending_reg)) & ~rst;

  nyk_ram_1r1w #(
      .WIDTH (INFO_W),
      .DEPTH (2 << BEAT_W),
      .ADDR_W(BEAT_W + 1)
  ) u_frame_store (
      .clk      (clk),
      .rd_enable(raw_read_enable),
      .rd_addr  ({raw_read_buffer, raw_read_addr}),
      .rd_data  (raw_read_data),
      .wr_enable(stored_beat),
      .wr_addr  ({frame_buffer_now, beat_index}),
      .wr_data  (s_info_tdata)
  );

  // BLOCKS
  wire [BLOCK_W-1:0] blocks_before = in_frame_reg ? blocks_reg : {BLOCK_W{1'b0}};
  wire [BLOCK_W-1:0] blocks_done;

  generate
    if (N > INFO_W) begin : g_two_beats
      // A block spans two beats, the even beat is held until the odd one.
      reg  [  INFO_W-1:0] low_beat_reg;
      reg                 valid_reg;
      reg  [       N-1:0] data_reg;
      reg  [WEIGHT_W-1:0] weight_out_reg;
      wire                block_complete = block_beat & beat_index[0];

      always @(posedge clk) begin
        if (block_beat & ~beat_index[0]) low_beat_reg <= s_info_tdata;
        if (block_complete) begin
          data_reg       <= {s_info_tdata, low_beat_reg};
          weight_out_reg <= frame_weight_now;
        end
      end

      always @(posedge clk) begin
        if (rst) valid_reg <= 1'b0;
        else valid_reg <= block_complete;
      end

      assign blocks_done  = blocks_before + {{(BLOCK_W - 1) {1'b0}}, block_complete};
      assign block_valid  = valid_reg & ~rst;
      assign block_data   = data_reg;
      assign block_weight = weight_out_reg;
    end else if (N == INFO_W) begin : g_one_beat
      reg                valid_reg;
      reg [       N-1:0] data_reg;
      reg [WEIGHT_W-1:0] weight_out_reg;

      always @(posedge clk) begin
        if (block_beat) begin
          data_reg       <= s_info_tdata;
          weight_out_reg <= frame_weight_now;
        end
      end

      always @(posedge clk) begin
        if (rst) valid_reg <= 1'b0;
        else valid_reg <= block_beat;
      end

      assign blocks_done  = blocks_before + {{(BLOCK_W - 1) {1'b0}}, block_beat};
      assign block_valid  = valid_reg & ~rst;
      assign block_data   = data_reg;
      assign block_weight = weight_out_reg;
    end else begin : g_queue
      // Several blocks share a beat and leave one a cycle, so block beats
      // wait in a queue deep enough for a whole frame's block region.
      localparam PER_BEAT = INFO_W / N;
      localparam PART_W = $clog2(PER_BEAT);
      localparam QUEUE_W = $clog2(BLOCK_BEATS);
      localparam [PART_W-1:0] LAST_PART = PER_BEAT[PART_W-1:0] - 1'b1;
      localparam [BLOCK_W-1:0] BLOCKS_PER_BEAT = PER_BEAT[BLOCK_W-1:0];

      reg [INFO_W-1:0] queue_data_reg[0:(1<<QUEUE_W)-1];
      reg [WEIGHT_W-1:0] queue_weight_reg[0:(1<<QUEUE_W)-1];
      reg [QUEUE_W:0] write_ptr_reg;
      reg [QUEUE_W:0] read_ptr_reg;
      reg [PART_W-1:0] part_reg;
      reg valid_reg;
      reg [N-1:0] data_reg;
      reg [WEIGHT_W-1:0] weight_out_reg;
      reg [N-1:0] part_data;
      wire queue_ready = write_ptr_reg != read_ptr_reg;
      wire [INFO_W-1:0] head_data = queue_data_reg[read_ptr_reg[QUEUE_W-1:0]];
      integer p;

      always @(*) begin
        part_data = head_data[N-1:0];
        for (p = 1; p < PER_BEAT; p = p + 1) begin
          if (part_reg == p[PART_W-1:0]) part_data = head_data[p*N+:N];
        end
      end

      always @(posedge clk) begin
        if (block_beat) begin
          queue_data_reg[write_ptr_reg[QUEUE_W-1:0]]   <= s_info_tdata;
          queue_weight_reg[write_ptr_reg[QUEUE_W-1:0]] <= frame_weight_now;
        end
        if (queue_ready) begin
          data_reg       <= part_data;
          weight_out_reg <= queue_weight_reg[read_ptr_reg[QUEUE_W-1:0]];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_ptr_reg <= {(QUEUE_W + 1) {1'b0}};
          read_ptr_reg  <= {(QUEUE_W + 1) {1'b0}};
          part_reg      <= {PART_W{1'b0}};
          valid_reg     <= 1'b0;
        end else begin
          valid_reg <= queue_ready;
          if (block_beat) write_ptr_reg <= write_ptr_reg + 1'b1;
          if (queue_ready) begin
            part_reg <= part_reg + 1'b1;
            if (part_reg == LAST_PART) read_ptr_reg <= read_ptr_reg + 1'b1;
          end
        end
      end

      assign blocks_done  = blocks_before + (block_beat ? BLOCKS_PER_BEAT : {BLOCK_W{1'b0}});
      assign block_valid  = valid_reg & ~rst;
      assign block_data   = data_reg;
      assign block_weight = weight_out_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) blocks_reg <= {BLOCK_W{1'b0}};
    else if (live_beat) blocks_reg <= blocks_done;
  end

  // FRAME EVENTS
  reg                store_valid_reg;
  reg                store_buffer_reg;
  reg [WEIGHT_W-1:0] store_weight_reg;
  reg                abort_valid_reg;
  reg                abort_buffer_reg;
  reg [ BLOCK_W-1:0] abort_blocks_reg;
  reg                frame_valid_reg;
  reg [WEIGHT_W-1:0] frame_weight_reg;
  reg                frame_change_reg;
  reg                frame_uncorrectable_reg;
  reg [  RATE_W-1:0] frame_rate_reg;
  reg                frame_buffer_reg;

  always @(posedge clk) begin
    if (rst) begin
      store_valid_reg <= 1'b0;
      abort_valid_reg <= 1'b0;
      frame_valid_reg <= 1'b0;
    end else begin
      store_valid_reg <= take_buffer;
      abort_valid_reg <= frame_stored & ends_error;
      frame_valid_reg <= stored_beat & ends_good;
    end
  end

  always @(posedge clk) begin
    store_buffer_reg        <= buffer_pick;
    store_weight_reg        <= rx_weight;
    abort_buffer_reg        <= frame_buffer_now;
    abort_blocks_reg        <= blocks_done;
    frame_weight_reg        <= weight_reg;
    frame_change_reg        <= change_reg;
    frame_uncorrectable_reg <= s_info_tuser[`NYK_TUSER_W-1];
    frame_rate_reg          <= s_info_tuser[RATE_W-1:0];
    frame_buffer_reg        <= buffer_reg;
  end

  // The valids are held low in the first cycle of a reset too
  assign store_valid         = store_valid_reg & ~rst;
  assign store_buffer        = store_buffer_reg;
  assign store_weight        = store_weight_reg;
  assign abort_valid         = abort_valid_reg & ~rst;
  assign abort_buffer        = abort_buffer_reg;
  assign abort_blocks        = abort_blocks_reg;
  assign frame_valid         = frame_valid_reg & ~rst;
  assign frame_weight        = frame_weight_reg;
  assign frame_change        = frame_change_reg;
  assign frame_uncorrectable = frame_uncorrectable_reg;
  assign frame_rate          = frame_rate_reg;
  assign frame_buffer        = frame_buffer_reg;

  assign rx_framing_error    = frame_enabled & frame_end & ~(ends_good & frame_stored);
  assign rx_frame_begin      = first_beat & rx_enable;
  assign rx_begin_weight     = rx_weight;

endmodule
