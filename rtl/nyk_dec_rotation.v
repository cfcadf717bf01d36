// Rotation of every stored posterior column, per buffer.
`include "nyk_defs.vh"

module nyk_dec_rotation (
    input wire clk,
    input wire rst,

    input wire [`NYK_BUFFERS-1:0] decode_start,

    // COMMITS
    input wire [              `NYK_WR_LANES-1:0] commit_valid,
    input wire [`NYK_WR_LANES*`NYK_BUF_ID_W-1:0] commit_buffer,
    input wire [              `NYK_WR_LANES-1:0] commit_used_a,
    input wire [              `NYK_WR_LANES-1:0] commit_used_b,
    input wire [   `NYK_WR_LANES*`NYK_COL_W-1:0] commit_column_a,
    input wire [   `NYK_WR_LANES*`NYK_COL_W-1:0] commit_column_b,
    input wire [ `NYK_WR_LANES*`NYK_SHIFT_W-1:0] commit_shift_a,
    input wire [ `NYK_WR_LANES*`NYK_SHIFT_W-1:0] commit_shift_b,

    // ISSUE LOOKUP
    input  wire [`NYK_BUF_ID_W-1:0] issue_buffer,
    input  wire [   `NYK_COL_W-1:0] issue_column_a,
    input  wire [   `NYK_COL_W-1:0] issue_column_b,
    output wire [ `NYK_SHIFT_W-1:0] issue_rotation_a,
    output wire [ `NYK_SHIFT_W-1:0] issue_rotation_b,

    // CHECK LOOKUP
    input  wire [`NYK_BUF_ID_W-1:0] check_lookup_buffer,
    input  wire [   `NYK_COL_W-1:0] check_lookup_column_a,
    input  wire [   `NYK_COL_W-1:0] check_lookup_column_b,
    output wire [ `NYK_SHIFT_W-1:0] check_rotation_a,
    output wire [ `NYK_SHIFT_W-1:0] check_rotation_b,

    // OUTPUT LOOKUP
    input  wire [`NYK_BUF_ID_W-1:0] rot_buffer,
    input  wire [   `NYK_COL_W-1:0] rot_column,
    output wire [ `NYK_SHIFT_W-1:0] rot_shift
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam LANES = `NYK_WR_LANES;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam COLS = `NYK_BASE_COLS;
  localparam COL_W = `NYK_COL_W;
  localparam SHIFT_W = `NYK_SHIFT_W;
  localparam ENTRIES = BUFFERS * COLS;
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam [ENTRY_W-1:0] ENTRY_STRIDE = COLS;

  integer e;
  integer l;

  reg [ENTRIES*SHIFT_W-1:0] rotation_reg;

  function [ENTRY_W-1:0] entry_index;
    input [ID_W-1:0] buffer;
    input [COL_W-1:0] column;
    begin
      entry_index = {{(ENTRY_W - ID_W) {1'b0}}, buffer} * ENTRY_STRIDE +
          {{(ENTRY_W - COL_W) {1'b0}}, column};
    end
  endfunction

  // Column numbers past 35 read as rotation 0.
  function [SHIFT_W-1:0] rotation_of;
    input [ENTRIES*SHIFT_W-1:0] table_bits;
    input [ID_W-1:0] buffer;
    input [COL_W-1:0] column;
    integer buffer_index;
    integer column_index;
    begin
      rotation_of = {SHIFT_W{1'b0}};
      for (buffer_index = 0; buffer_index < BUFFERS; buffer_index = buffer_index + 1) begin
        for (column_index = 0; column_index < COLS; column_index = column_index + 1) begin
          if (buffer == buffer_index[ID_W-1:0] && column == column_index[COL_W-1:0])
            rotation_of = table_bits[(buffer_index*COLS+column_index)*SHIFT_W+:SHIFT_W];
        end
      end
    end
  endfunction

  // Lanes never write one buffer in a cycle and a pair holds two columns, so
  // the four commit ports never meet on one entry.
  always @(posedge clk) begin
    if (rst) begin
      rotation_reg <= {(ENTRIES * SHIFT_W) {1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (commit_valid[l] && commit_used_a[l] && entry_index(
                  commit_buffer[l*ID_W+:ID_W], commit_column_a[l*COL_W+:COL_W]
              ) == e[ENTRY_W-1:0])
            rotation_reg[e*SHIFT_W+:SHIFT_W] <= commit_shift_a[l*SHIFT_W+:SHIFT_W];
          if (commit_valid[l] && commit_used_b[l] && entry_index(
                  commit_buffer[l*ID_W+:ID_W], commit_column_b[l*COL_W+:COL_W]
              ) == e[ENTRY_W-1:0])
            rotation_reg[e*SHIFT_W+:SHIFT_W] <= commit_shift_b[l*SHIFT_W+:SHIFT_W];
        end
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (decode_start[e/COLS]) rotation_reg[e*SHIFT_W+:SHIFT_W] <= {SHIFT_W{1'b0}};
      end
    end
  end

  assign issue_rotation_a = rotation_of(rotation_reg, issue_buffer, issue_column_a);
  assign issue_rotation_b = rotation_of(rotation_reg, issue_buffer, issue_column_b);
  assign check_rotation_a = rotation_of(rotation_reg, check_lookup_buffer, check_lookup_column_a);
  assign check_rotation_b = rotation_of(rotation_reg, check_lookup_buffer, check_lookup_column_b);
  assign rot_shift = rotation_of(rotation_reg, rot_buffer, rot_column);

endmodule
