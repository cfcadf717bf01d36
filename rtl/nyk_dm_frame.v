// Double frame buffer that assembles information frames and sends them to the codec.
`include "nyk_defs.vh"

module nyk_dm_frame #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                        clk,
    input  wire                        rst,
    // Input unit
    output wire                        frame_grant,
    input  wire                        begin_valid,
    input  wire [`NYK_DM_WEIGHT_W-1:0] begin_weight,
    input  wire                        raw_valid,
    input  wire [     `NYK_INFO_W-1:0] raw_data,
    // Matcher
    input  wire                        match_valid,
    input  wire [          LIFT/2-1:0] match_data,
    // Information to the codec
    output wire [     `NYK_INFO_W-1:0] m_info_tdata,
    output wire                        m_info_tvalid,
    input  wire                        m_info_tready,
    output wire                        m_info_tlast,
    output wire                        m_info_tuser,
    // Registers
    output wire                        tx_frame_sent,
    output wire                        tx_frame_shaped
);

  localparam N = LIFT / 2;
  localparam BEAT_W = `NYK_INFO_W;
  localparam FRAME_BEATS = 24 * LIFT / BEAT_W;
  localparam BEAT_INDEX_W = $clog2(FRAME_BEATS);
  localparam BLOCKS = `NYK_DM_BLOCKS;
  localparam BLOCK_INDEX_W = `NYK_DM_BLOCK_W;
  localparam BLOCK_BEATS = BLOCKS * N / BEAT_W;  // first raw beat of a shaped frame

  // A block store row is one block, or one beat that holds several blocks.
  localparam ROW_W = (N > BEAT_W) ? N : BEAT_W;
  localparam BLOCKS_PER_ROW = ROW_W / N;
  localparam BEATS_PER_ROW = ROW_W / BEAT_W;
  localparam BLOCK_ROWS = BLOCKS / BLOCKS_PER_ROW;
  localparam ROW_INDEX_W = $clog2(BLOCK_ROWS);
  localparam ROW_SHIFT = $clog2(BLOCKS_PER_ROW);
  localparam BEAT_SHIFT = $clog2(BEATS_PER_ROW);

  localparam [31:0] LAST_BEAT_VALUE = FRAME_BEATS - 1;
  localparam [31:0] LAST_BLOCK_VALUE = BLOCKS - 1;
  localparam [31:0] FIRST_RAW_VALUE = BLOCK_BEATS;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = LAST_BEAT_VALUE[BEAT_INDEX_W-1:0];
  localparam [BEAT_INDEX_W-1:0] FIRST_RAW_SHAPED = FIRST_RAW_VALUE[BEAT_INDEX_W-1:0];
  localparam [BLOCK_INDEX_W-1:0] LAST_BLOCK = LAST_BLOCK_VALUE[BLOCK_INDEX_W-1:0];

  function [1:0] select;
    input index;
    select = index ? 2'b10 : 2'b01;
  endfunction

  // BUFFER STATE
  reg [1:0] busy_reg;  // begun and not yet sent
  reg [1:0] shaped_reg;
  reg [1:0] raw_done_reg;
  reg [1:0] blocks_done_reg;
  reg [1:0] issued_reg;  // every beat read out
  reg begin_buffer_reg;
  reg oldest_buffer_reg;

  wire [1:0] complete = busy_reg & raw_done_reg & blocks_done_reg & ~issued_reg;

  assign frame_grant = !busy_reg[begin_buffer_reg];

  // RAW BEATS
  reg raw_buffer_reg;
  reg [BEAT_INDEX_W-1:0] raw_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      raw_buffer_reg <= 1'b0;
      raw_index_reg  <= {BEAT_INDEX_W{1'b0}};
    end else if (begin_valid) begin
      raw_buffer_reg <= begin_buffer_reg;
      raw_index_reg <= (begin_weight == {`NYK_DM_WEIGHT_W{1'b0}}) ?
          {BEAT_INDEX_W{1'b0}} : FIRST_RAW_SHAPED;
    end else if (raw_valid) begin
      raw_index_reg <= raw_index_reg + 1'b1;
    end
  end

  wire raw_last = raw_valid && (raw_index_reg == LAST_BEAT);

  // MATCHER BLOCKS
  // Blocks leave in the order their frames began. The first block of a
  // frame goes to the older buffer that still waits for blocks.
  reg match_buffer_reg;
  reg [BLOCK_INDEX_W-1:0] block_index_reg;

  wire [1:0] waiting = busy_reg & shaped_reg & ~blocks_done_reg;
  wire first_buffer = waiting[oldest_buffer_reg] ? oldest_buffer_reg : !oldest_buffer_reg;
  wire match_buffer = (block_index_reg == {BLOCK_INDEX_W{1'b0}}) ? first_buffer : match_buffer_reg;
  wire block_last = match_valid && (block_index_reg == LAST_BLOCK);

  always @(posedge clk) begin
    if (rst) begin
      match_buffer_reg <= 1'b0;
      block_index_reg  <= {BLOCK_INDEX_W{1'b0}};
    end else if (match_valid) begin
      match_buffer_reg <= match_buffer;
      block_index_reg  <= block_last ? {BLOCK_INDEX_W{1'b0}} : block_index_reg + 1'b1;
    end
  end

  wire [ROW_W-1:0] row_data;
  wire row_write;

  generate
    if (BLOCKS_PER_ROW > 1) begin : g_gather
      // Earlier blocks of the row shift down to its low bits.
      reg  [  ROW_W-N-1:0] gather_reg;
      wire [ROW_SHIFT-1:0] slot = block_index_reg[ROW_SHIFT-1:0];

      if (BLOCKS_PER_ROW == 2) begin : g_pair
        always @(posedge clk) begin
          if (match_valid) gather_reg <= match_data;
        end
      end else begin : g_shift
        always @(posedge clk) begin
          if (match_valid) gather_reg <= {match_data, gather_reg[ROW_W-N-1:N]};
        end
      end

      assign row_data  = {match_data, gather_reg};
      assign row_write = match_valid && (&slot);
    end else begin : g_direct
      assign row_data  = match_data;
      assign row_write = match_valid;
    end
  endgenerate

  wire [ROW_INDEX_W-1:0] row_index = block_index_reg[ROW_SHIFT+:ROW_INDEX_W];

  // FRAME BOOKKEEPING
  reg read_buffer_reg;
  reg [BEAT_INDEX_W-1:0] read_beat_reg;
  wire out_pop;
  wire out_last;
  wire read_issue;
  wire read_last = read_issue && (read_beat_reg == LAST_BEAT);
  wire frame_sent = out_pop && out_last;

  wire begin_shaped = begin_weight != {`NYK_DM_WEIGHT_W{1'b0}};
  wire [1:0] begin_mask = begin_valid ? select(begin_buffer_reg) : 2'b00;
  wire [1:0] raw_mask = raw_last ? select(raw_buffer_reg) : 2'b00;
  wire [1:0] block_mask = block_last ? select(match_buffer) : 2'b00;
  wire [1:0] issued_mask = read_last ? select(read_buffer_reg) : 2'b00;
  wire [1:0] sent_mask = frame_sent ? select(oldest_buffer_reg) : 2'b00;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg          <= 2'b00;
      shaped_reg        <= 2'b00;
      raw_done_reg      <= 2'b00;
      blocks_done_reg   <= 2'b00;
      issued_reg        <= 2'b00;
      begin_buffer_reg  <= 1'b0;
      oldest_buffer_reg <= 1'b0;
    end else begin
      busy_reg <= (busy_reg | begin_mask) & ~sent_mask;
      shaped_reg <= (shaped_reg & ~begin_mask) | (begin_mask & {2{begin_shaped}});
      raw_done_reg <= (raw_done_reg & ~begin_mask) | raw_mask;
      blocks_done_reg <= (blocks_done_reg & ~begin_mask) | (begin_mask & {2{!begin_shaped}}) |
          block_mask;
      issued_reg <= (issued_reg & ~begin_mask) | issued_mask;
      if (begin_valid) begin_buffer_reg <= !begin_buffer_reg;
      if (frame_sent) oldest_buffer_reg <= !oldest_buffer_reg;
    end
  end

  // STORES
  wire [ROW_W-1:0] block_read_data;
  wire [BEAT_W-1:0] raw_read_data;
  wire read_block = shaped_reg[read_buffer_reg] && (read_beat_reg < FIRST_RAW_SHAPED);
  wire [ROW_INDEX_W-1:0] read_row = read_beat_reg[BEAT_SHIFT+:ROW_INDEX_W];

  nyk_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (2 << ROW_INDEX_W),
      .ADDR_W(ROW_INDEX_W + 1)
  ) u_block_store (
      .clk      (clk),
      .rd_enable(read_issue && read_block),
      .rd_addr  ({read_buffer_reg, read_row}),
      .rd_data  (block_read_data),
      .wr_enable(row_write),
      .wr_addr  ({match_buffer, row_index}),
      .wr_data  (row_data)
  );

  nyk_ram_1r1w #(
      .WIDTH (BEAT_W),
      .DEPTH (2 << BEAT_INDEX_W),
      .ADDR_W(BEAT_INDEX_W + 1)
  ) u_raw_store (
      .clk      (clk),
      .rd_enable(read_issue && !read_block),
      .rd_addr  ({read_buffer_reg, read_beat_reg}),
      .rd_data  (raw_read_data),
      .wr_enable(raw_valid),
      .wr_addr  ({raw_buffer_reg, raw_index_reg}),
      .wr_data  (raw_data)
  );

  // READ OUT
  // A read is issued only when the beat it returns finds a place in the
  // output or skid register, so a frame once started is sent without a gap.
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_last_reg;
  reg out_first_reg;
  reg skid_valid_reg;
  reg [BEAT_W-1:0] skid_data_reg;
  reg skid_last_reg;
  reg skid_first_reg;
  reg return_valid_reg;
  reg return_block_reg;
  reg return_last_reg;
  reg return_first_reg;

  assign out_pop  = out_valid_reg && m_info_tready;
  assign out_last = out_last_reg;

  wire [1:0] held = {1'b0, out_valid_reg} + {1'b0, skid_valid_reg} + {1'b0, return_valid_reg};
  wire space = (held - {1'b0, out_pop}) <= 2'd1;
  assign read_issue = complete[read_buffer_reg] && space;

  always @(posedge clk) begin
    if (rst) begin
      read_buffer_reg <= 1'b0;
      read_beat_reg   <= {BEAT_INDEX_W{1'b0}};
    end else if (read_issue) begin
      read_beat_reg <= read_last ? {BEAT_INDEX_W{1'b0}} : read_beat_reg + 1'b1;
      if (read_last) read_buffer_reg <= !read_buffer_reg;
    end
  end

  wire return_upper;

  generate
    if (BEATS_PER_ROW > 1) begin : g_upper
      reg upper_reg;

      always @(posedge clk) begin
        if (read_issue) upper_reg <= read_beat_reg[0];
      end

      assign return_upper = upper_reg;
    end else begin : g_lower
      assign return_upper = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) return_valid_reg <= 1'b0;
    else return_valid_reg <= read_issue;
  end

  always @(posedge clk) begin
    if (read_issue) begin
      return_block_reg <= read_block;
      return_last_reg  <= read_last;
      return_first_reg <= read_beat_reg == {BEAT_INDEX_W{1'b0}};
    end
  end

  wire [BEAT_W-1:0] block_beat = return_upper ?
      block_read_data[ROW_W-1-:BEAT_W] : block_read_data[BEAT_W-1:0];
  wire [BEAT_W-1:0] return_data = return_block_reg ? block_beat : raw_read_data;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (!out_valid_reg || out_pop) begin
      out_valid_reg  <= skid_valid_reg || return_valid_reg;
      skid_valid_reg <= skid_valid_reg && return_valid_reg;
    end else if (return_valid_reg) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!out_valid_reg || out_pop) begin
      if (skid_valid_reg) begin
        out_data_reg  <= skid_data_reg;
        out_last_reg  <= skid_last_reg;
        out_first_reg <= skid_first_reg;
      end else begin
        out_data_reg  <= return_data;
        out_last_reg  <= return_last_reg;
        out_first_reg <= return_first_reg;
      end
    end
    if (return_valid_reg && (skid_valid_reg || (out_valid_reg && !out_pop))) begin
      skid_data_reg  <= return_data;
      skid_last_reg  <= return_last_reg;
      skid_first_reg <= return_first_reg;
    end
  end

  assign m_info_tdata = out_data_reg;
  assign m_info_tvalid = out_valid_reg && !rst;
  assign m_info_tlast = out_last_reg && out_valid_reg;
  assign m_info_tuser = out_first_reg && m_info_tvalid;

  // REGISTERS
  assign tx_frame_sent = frame_sent;
  assign tx_frame_shaped = shaped_reg[oldest_buffer_reg];

endmodule
