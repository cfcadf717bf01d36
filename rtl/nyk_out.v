// Information output: reads a released frame and streams its beats.
`include "nyk_defs.vh"

module nyk_out #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    // RELEASE
    input  wire                        release_start,
    input  wire [   `NYK_BUF_ID_W-1:0] release_buffer,
    input  wire [     `NYK_RATE_W-1:0] release_rate,
    input  wire                        release_fill,
    output wire                        out_rd_valid,
    output wire [      `NYK_COL_W-1:0] out_rd_column,
    input  wire [`NYK_POST_W*LIFT-1:0] out_rd_post,

    // ROTATION LOOKUP
    output wire [`NYK_BUF_ID_W-1:0] rot_buffer,
    output wire [   `NYK_COL_W-1:0] rot_column,
    // Rotations stay below LIFT, so the high bits are zero below Z = 256.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `NYK_SHIFT_W-1:0] rot_shift,
    /* verilator lint_on UNUSEDSIGNAL */

    // CHECK RESULT
    input wire                     check_done,
    input wire [`NYK_BUF_ID_W-1:0] check_done_buffer,
    input wire                     check_uncorrectable,
    input wire [  `NYK_ITER_W-1:0] check_iterations,

    // INFORMATION STREAM
    output wire [ `NYK_INFO_W-1:0] m_info_tdata,
    output wire                    m_info_tvalid,
    output wire                    m_info_tlast,
    output wire [`NYK_TUSER_W-1:0] m_info_tuser,

    // EVENTS
    output wire ev_frame_delivered,
    output wire ev_frame_uncorrectable
);

  function integer ceil_log2;
    input integer value;
    integer rest;
    begin
      ceil_log2 = 0;
      rest = value - 1;
      while (rest > 0) begin
        ceil_log2 = ceil_log2 + 1;
        rest = rest >>> 1;
      end
    end
  endfunction

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam COL_W = `NYK_COL_W;
  localparam ITER_W = `NYK_ITER_W;
  localparam INFO_W = `NYK_INFO_W;
  localparam TUSER_W = `NYK_TUSER_W;
  localparam POST_W = `NYK_POST_W;
  localparam INFO_COLS = `NYK_INFO_COLS;
  localparam FRAME_BEATS = INFO_COLS * LIFT / INFO_W;
  localparam BEAT_W = ceil_log2(FRAME_BEATS + 1);
  localparam ROT_W = ceil_log2(LIFT);
  localparam ROT_SPLIT = ROT_W / 2;

  // Below Z = 64 a beat spans two columns, but the port reads one column a
  // cycle. Such a frame is read whole into a frame register as soon as its
  // check is done, and the beats leave from there.
  localparam PREFETCH = LIFT < INFO_W;
  localparam COLUMN_BEATS = PREFETCH ? 1 : LIFT / INFO_W;
  localparam PHASE_W = COLUMN_BEATS > 1 ? ceil_log2(COLUMN_BEATS) : 1;
  localparam [PHASE_W-1:0] LAST_PHASE = COLUMN_BEATS[PHASE_W-1:0] - 1'b1;
  localparam [COL_W-1:0] LAST_COLUMN = INFO_COLS[COL_W-1:0] - 1'b1;
  localparam [BEAT_W-1:0] LAST_BEAT = FRAME_BEATS[BEAT_W-1:0] - 1'b1;

  // Release start delayed by one to six cycles. Reads of a streamed frame
  // start two cycles after release_start and beats leave eight after it.
  localparam START_LINE = `NYK_OUT_PIPE - 2;
  localparam REQUEST_TAP = 0;
  localparam DATA_LAT = `NYK_BUF_RD_LAT + 1;  // request to registered hard decisions
  localparam BEAT_TAP = START_LINE - 1;

  integer                      i;

  // FRAME SIDEBAND
  reg     [       BUFFERS-1:0] uncorrectable_reg;
  reg     [BUFFERS*ITER_W-1:0] iterations_reg;
  reg     [          ID_W-1:0] frame_buffer_reg;
  reg     [       TUSER_W-1:0] frame_tuser_reg;
  reg     [    START_LINE-1:0] start_line_reg;
  reg     [       TUSER_W-1:0] release_tuser;

  always @(*) begin
    release_tuser = {TUSER_W{1'b0}};
    for (i = 0; i < BUFFERS; i = i + 1) begin
      if (release_buffer == i[ID_W-1:0]) begin
        release_tuser = {uncorrectable_reg[i], iterations_reg[i*ITER_W+:ITER_W], release_rate};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      uncorrectable_reg <= {BUFFERS{1'b0}};
      iterations_reg    <= {(BUFFERS * ITER_W) {1'b0}};
      frame_buffer_reg  <= {ID_W{1'b0}};
      frame_tuser_reg   <= {TUSER_W{1'b0}};
      start_line_reg    <= {START_LINE{1'b0}};
    end else begin
      for (i = 0; i < BUFFERS; i = i + 1) begin
        if (check_done && check_done_buffer == i[ID_W-1:0]) begin
          uncorrectable_reg[i]             <= check_uncorrectable;
          iterations_reg[i*ITER_W+:ITER_W] <= check_iterations;
        end
      end
      if (release_start) begin
        frame_buffer_reg <= release_buffer;
        frame_tuser_reg  <= release_tuser;
      end
      start_line_reg <= {start_line_reg[START_LINE-2:0], release_start & ~release_fill};
    end
  end

  // COLUMN READS
  wire               request_start = PREFETCH ? check_done : start_line_reg[REQUEST_TAP];
  wire [   ID_W-1:0] request_start_buffer = PREFETCH ? check_done_buffer : frame_buffer_reg;
  reg                request_active_reg;
  reg  [  COL_W-1:0] request_column_reg;
  reg  [PHASE_W-1:0] request_phase_reg;
  reg  [   ID_W-1:0] request_buffer_reg;
  wire               request_issue = request_active_reg & (request_phase_reg == {PHASE_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      request_active_reg <= 1'b0;
      request_column_reg <= {COL_W{1'b0}};
      request_phase_reg  <= {PHASE_W{1'b0}};
      request_buffer_reg <= {ID_W{1'b0}};
    end else if (request_start) begin
      request_active_reg <= 1'b1;
      request_column_reg <= {COL_W{1'b0}};
      request_phase_reg  <= {PHASE_W{1'b0}};
      request_buffer_reg <= request_start_buffer;
    end else if (request_active_reg) begin
      if (request_phase_reg == LAST_PHASE) request_phase_reg <= {PHASE_W{1'b0}};
      else request_phase_reg <= request_phase_reg + 1'b1;
      if (request_issue) begin
        request_column_reg <= request_column_reg + 1'b1;
        if (request_column_reg == LAST_COLUMN) request_active_reg <= 1'b0;
      end
    end
  end

  assign out_rd_valid  = request_issue;
  assign out_rd_column = request_column_reg;
  assign rot_buffer    = request_buffer_reg;
  assign rot_column    = request_column_reg;

  // READ PIPELINE
  // The rotation is looked up with the request and travels with it until
  // the hard decisions of the data are registered.
  reg [DATA_LAT-1:0] read_valid_reg;
  reg [   ROT_W-1:0] read_shift_reg [0:DATA_LAT-1];

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= {DATA_LAT{1'b0}};
    end else begin
      read_valid_reg <= {read_valid_reg[DATA_LAT-2:0], request_issue};
    end
  end

  always @(posedge clk) begin
    read_shift_reg[0] <= rot_shift[ROT_W-1:0];
    for (i = 1; i < DATA_LAT; i = i + 1) begin
      read_shift_reg[i] <= read_shift_reg[i-1];
    end
  end

  wire [ROT_W-1:0] data_shift = read_shift_reg[DATA_LAT-1];
  wire             data_valid = read_valid_reg[DATA_LAT-1];

  // HARD DECISIONS
  // They are registered before the rotation, because the buffer drives the
  // read data from across the unit border.
  reg  [ LIFT-1:0] data_hard;
  reg  [ LIFT-1:0] data_hard_reg;

  always @(*) begin
    for (i = 0; i < LIFT; i = i + 1) begin
      data_hard[i] = out_rd_post[i*POST_W+POST_W-1] | (out_rd_post[i*POST_W+:POST_W] == {POST_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    data_hard_reg <= data_hard;
  end

  // ROTATION BACK TO NATURAL ORDER
  // Lane j holds bit (j + r) mod Z, so bit i is taken from lane (i - r) mod Z.
  // The low shift bits are applied first and the high bits one stage later.
  reg [ LIFT-1:0] rotate_low;
  reg [ LIFT-1:0] rotate_high;
  reg [ LIFT-1:0] rotate_low_reg;
  reg [ROT_W-1:0] rotate_shift_reg;
  reg             rotate_valid_reg;

  always @(*) begin
    rotate_low = data_hard_reg;
    for (i = 0; i < ROT_SPLIT; i = i + 1) begin
      if (data_shift[i]) rotate_low = (rotate_low << (1 << i)) | (rotate_low >> (LIFT - (1 << i)));
    end
  end

  always @(posedge clk) begin
    if (rst) rotate_valid_reg <= 1'b0;
    else rotate_valid_reg <= data_valid;
  end

  always @(posedge clk) begin
    rotate_low_reg   <= rotate_low;
    rotate_shift_reg <= data_shift;
  end

  always @(*) begin
    rotate_high = rotate_low_reg;
    for (i = ROT_SPLIT; i < ROT_W; i = i + 1) begin
      if (rotate_shift_reg[i])
        rotate_high = (rotate_high << (1 << i)) | (rotate_high >> (LIFT - (1 << i)));
    end
  end

  // BEATS
  reg               beat_active_reg;
  reg  [BEAT_W-1:0] beat_count_reg;
  wire [INFO_W-1:0] beat_data;
  wire              beat_last = beat_active_reg & (beat_count_reg == LAST_BEAT);

  generate
    if (PREFETCH) begin : g_prefetch
      // Column of each word in the read pipeline, up to the frame register
      localparam COLUMN_LINE = DATA_LAT + 1;
      reg     [COLUMN_LINE*COL_W-1:0] column_line_reg;
      reg     [   INFO_COLS*LIFT-1:0] frame_reg;
      reg     [           INFO_W-1:0] frame_beat;
      wire    [            COL_W-1:0] frame_column = column_line_reg[COLUMN_LINE*COL_W-1-:COL_W];
      integer                         k;

      always @(posedge clk) begin
        column_line_reg <= {column_line_reg[(COLUMN_LINE-1)*COL_W-1:0], request_column_reg};
      end

      always @(posedge clk) begin
        for (k = 0; k < INFO_COLS; k = k + 1) begin
          if (rotate_valid_reg && frame_column == k[COL_W-1:0])
            frame_reg[k*LIFT+:LIFT] <= rotate_high;
        end
      end

      always @(*) begin
        frame_beat = {INFO_W{1'b0}};
        for (k = 0; k < FRAME_BEATS; k = k + 1) begin
          if (beat_count_reg == k[BEAT_W-1:0]) frame_beat = frame_reg[k*INFO_W+:INFO_W];
        end
      end

      assign beat_data = frame_beat;
    end else begin : g_stream
      reg [LIFT-1:0] column_reg;
      reg [INFO_W-1:0] column_beat;
      integer k;

      always @(posedge clk) begin
        if (rotate_valid_reg) column_reg <= rotate_high;
      end

      always @(*) begin
        column_beat = {INFO_W{1'b0}};
        for (k = 0; k < COLUMN_BEATS; k = k + 1) begin
          if ((beat_count_reg[PHASE_W-1:0] & LAST_PHASE) == k[PHASE_W-1:0]) begin
            column_beat = column_reg[k*INFO_W+:INFO_W];
          end
        end
      end

      assign beat_data = column_beat;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      beat_active_reg <= 1'b0;
      beat_count_reg  <= {BEAT_W{1'b0}};
    end else if (start_line_reg[BEAT_TAP]) begin
      beat_active_reg <= 1'b1;
      beat_count_reg  <= {BEAT_W{1'b0}};
    end else if (beat_active_reg) begin
      beat_count_reg <= beat_count_reg + 1'b1;
      if (beat_last) beat_active_reg <= 1'b0;
    end
  end

  // STREAM REGISTERS
  reg [INFO_W-1:0] tdata_reg;
  reg              tvalid_reg;
  reg              tlast_reg;
  reg              ev_frame_delivered_reg;
  reg              ev_frame_uncorrectable_reg;

  always @(posedge clk) begin
    if (beat_active_reg) tdata_reg <= beat_data;
  end

  always @(posedge clk) begin
    if (rst) begin
      tvalid_reg                 <= 1'b0;
      tlast_reg                  <= 1'b0;
      ev_frame_delivered_reg     <= 1'b0;
      ev_frame_uncorrectable_reg <= 1'b0;
    end else begin
      tvalid_reg                 <= beat_active_reg;
      tlast_reg                  <= beat_last;
      ev_frame_delivered_reg     <= beat_last;
      ev_frame_uncorrectable_reg <= beat_last & frame_tuser_reg[TUSER_W-1];
    end
  end

  // The valid is also held low by rst itself, so the port is quiet from the
  // first cycle of a reset.
  assign m_info_tdata           = tdata_reg;
  assign m_info_tvalid          = tvalid_reg & ~rst;
  assign m_info_tlast           = tlast_reg & ~rst;
  assign m_info_tuser           = frame_tuser_reg;
  assign ev_frame_delivered     = ev_frame_delivered_reg;
  assign ev_frame_uncorrectable = ev_frame_uncorrectable_reg;

endmodule
