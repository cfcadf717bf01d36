// Matcher: turns blocks of input bits into blocks of N bits with exactly W ones.
`include "nyk_defs.vh"

module nyk_dm_match #(
    parameter LIFT = `NYK_LIFT,
    parameter LANES = 10,
    parameter INTERLEAVE = 4
) (
    input wire clk,
    input wire rst,

    // BLOCKS IN
    input  wire                        block_valid,
    input  wire [          LIFT/2-1:0] block_data,    // first input bit at LIFT/2-1
    input  wire [`NYK_DM_WEIGHT_W-1:0] block_weight,
    output wire                        block_ready,

    // BLOCKS OUT
    output reg              match_valid,
    output reg [LIFT/2-1:0] match_data    // output bit i at bit i
);

  localparam N = LIFT / 2;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam RATIO_W = `NYK_DM_RATIO_W;

  // QUEUE AND LANE CHOICE
  wire [         LANES-1:0] lane_open;
  wire [         LANES-1:0] start_valid;
  wire [             N-1:0] start_data;
  wire [      WEIGHT_W-1:0] start_weight;
  wire [       RATIO_W-1:0] start_ratio;

  // The matcher pads its own input, and its latency is counted from a
  // block's start, so it has no use for the size or the wait.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`NYK_DM_SIZE_W-1:0] start_size;
  wire [               1:0] start_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  nyk_dm_issue #(
      .LIFT  (LIFT),
      .LANES (LANES),
      .DEPTH (2),
      .WAIT_W(2)
  ) u_issue (
      .clk         (clk),
      .rst         (rst),
      .block_valid (block_valid),
      .block_data  (block_data),
      .block_weight(block_weight),
      .block_ready (block_ready),
      .lane_open   (lane_open),
      .start_valid (start_valid),
      .start_data  (start_data),
      .start_weight(start_weight),
      .start_ratio (start_ratio),
      .start_size  (start_size),
      .start_wait  (start_wait)
  );

  // LANES
  wire [  LANES-1:0] done_valid;
  wire [LANES*N-1:0] done_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      nyk_dm_match_lane #(
          .LIFT      (LIFT),
          .INTERLEAVE(INTERLEAVE)
      ) u_lane (
          .clk         (clk),
          .rst         (rst),
          .start_valid (start_valid[lane]),
          .start_data  (start_data),
          .start_weight(start_weight),
          .start_ratio (start_ratio),
          .slot_open   (lane_open[lane]),
          .done_valid  (done_valid[lane]),
          .done_data   (done_data[lane*N+:N])
      );
    end
  endgenerate

  // OUTPUT
  // At most one lane finishes in a cycle, and a lane's data is zero while
  // it does not, so the lanes are merged by OR.
  reg     [N-1:0] merged;
  integer         index;

  always @(*) begin
    merged = {N{1'b0}};
    for (index = 0; index < LANES; index = index + 1) merged = merged | done_data[index*N+:N];
  end

  always @(posedge clk) begin
    if (rst) begin
      match_valid <= 1'b0;
      match_data  <= {N{1'b0}};
    end else begin
      match_valid <= (done_valid != {LANES{1'b0}});
      match_data  <= merged;
    end
  end

endmodule
