// Storage of one frame buffer with its write and read port muxes.
`include "nyk_defs.vh"

module nyk_buf_frame #(
    parameter LIFT  = `NYK_LIFT,
    parameter LANES = `NYK_WR_LANES
) (
    input wire clk,

    // SYNC WRITE
    input wire                        sync_write,
    input wire                        sync_bank,
    input wire [     `NYK_WORD_W-1:0] sync_word,
    input wire [`NYK_POST_W*LIFT-1:0] sync_post,
    input wire [            LIFT-1:0] sync_hard,

    // DECODER WRITE LANES
    input wire [                 LANES-1:0] lane_write_a,
    input wire [                 LANES-1:0] lane_write_b,
    input wire [     LANES*`NYK_WORD_W-1:0] lane_word_a,
    input wire [     LANES*`NYK_WORD_W-1:0] lane_word_b,
    input wire [LANES*`NYK_POST_W*LIFT-1:0] lane_post_a,
    input wire [LANES*`NYK_POST_W*LIFT-1:0] lane_post_b,

    // READ PORT
    input  wire                        read_a,
    input  wire                        read_b,
    input  wire                        read_hard,
    input  wire [     `NYK_WORD_W-1:0] read_word_a,
    input  wire [     `NYK_WORD_W-1:0] read_word_b,
    output wire [`NYK_POST_W*LIFT-1:0] post_a,
    output wire [`NYK_POST_W*LIFT-1:0] post_b,
    output wire [            LIFT-1:0] hard_a,
    output wire [            LIFT-1:0] hard_b
);

  localparam POST_W = `NYK_POST_W * LIFT;
  localparam WORD_W = `NYK_WORD_W;
  localparam DEPTH = `NYK_BANK_WORDS;

  wire                 sync_write_a = sync_write & ~sync_bank;
  wire                 sync_write_b = sync_write & sync_bank;

  reg                  write_a;
  reg     [WORD_W-1:0] write_word_a;
  reg     [POST_W-1:0] write_post_a;
  reg                  write_b;
  reg     [WORD_W-1:0] write_word_b;
  reg     [POST_W-1:0] write_post_b;
  integer              lane;

  // WRITE MUXES
  // The ownership rules leave at most one writer a bank in any cycle, so an
  // AND-OR mux is enough and no priority chain sits on the data path.
  always @(*) begin
    write_a      = sync_write_a;
    write_word_a = {WORD_W{sync_write_a}} & sync_word;
    write_post_a = {POST_W{sync_write_a}} & sync_post;
    write_b      = sync_write_b;
    write_word_b = {WORD_W{sync_write_b}} & sync_word;
    write_post_b = {POST_W{sync_write_b}} & sync_post;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      write_a = write_a | lane_write_a[lane];
      write_word_a = write_word_a | ({WORD_W{lane_write_a[lane]}} & lane_word_a[lane*WORD_W+:WORD_W]);
      write_post_a = write_post_a | ({POST_W{lane_write_a[lane]}} & lane_post_a[lane*POST_W+:POST_W]);
      write_b = write_b | lane_write_b[lane];
      write_word_b = write_word_b | ({WORD_W{lane_write_b[lane]}} & lane_word_b[lane*WORD_W+:WORD_W]);
      write_post_b = write_post_b | ({POST_W{lane_write_b[lane]}} & lane_post_b[lane*POST_W+:POST_W]);
    end
  end

  // POSTERIOR BANKS
  nyk_ram_1r1w #(
      .WIDTH (POST_W),
      .DEPTH (DEPTH),
      .ADDR_W(WORD_W)
  ) u_post_a (
      .clk      (clk),
      .rd_enable(read_a),
      .rd_addr  (read_word_a),
      .rd_data  (post_a),
      .wr_enable(write_a),
      .wr_addr  (write_word_a),
      .wr_data  (write_post_a)
  );

  nyk_ram_1r1w #(
      .WIDTH (POST_W),
      .DEPTH (DEPTH),
      .ADDR_W(WORD_W)
  ) u_post_b (
      .clk      (clk),
      .rd_enable(read_b),
      .rd_addr  (read_word_b),
      .rd_data  (post_b),
      .wr_enable(write_b),
      .wr_addr  (write_word_b),
      .wr_data  (write_post_b)
  );

  // HARD-DECISION BANKS
  nyk_ram_1r1w #(
      .WIDTH (LIFT),
      .DEPTH (DEPTH),
      .ADDR_W(WORD_W)
  ) u_hard_a (
      .clk      (clk),
      .rd_enable(read_hard),
      .rd_addr  (read_word_a),
      .rd_data  (hard_a),
      .wr_enable(sync_write_a),
      .wr_addr  (sync_word),
      .wr_data  (sync_hard)
  );

  nyk_ram_1r1w #(
      .WIDTH (LIFT),
      .DEPTH (DEPTH),
      .ADDR_W(WORD_W)
  ) u_hard_b (
      .clk      (clk),
      .rd_enable(read_hard),
      .rd_addr  (read_word_b),
      .rd_data  (hard_b),
      .wr_enable(sync_write_b),
      .wr_addr  (sync_word),
      .wr_data  (sync_hard)
  );

endmodule
