// Dematcher: turns received blocks back into their input bits, with a fixed latency.
`include "nyk_defs.vh"

module nyk_dm_dematch #(
    parameter LIFT = `NYK_LIFT,
    parameter LANES = 20,
    parameter INTERLEAVE = 3
) (
    input wire clk,
    input wire rst,

    // BLOCKS IN
    input wire                        block_valid,
    input wire [          LIFT/2-1:0] block_data,   // received bit i at bit i
    input wire [`NYK_DM_WEIGHT_W-1:0] block_weight,

    // RESULTS
    output wire              result_valid,
    output wire [LIFT/2-1:0] result_data,         // x in its low k bits
    output wire              result_weight_error
);

  localparam N = LIFT / 2;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam RATIO_W = `NYK_DM_RATIO_W;
  localparam SIZE_W = `NYK_DM_SIZE_W;
  localparam RANGE_W = `NYK_DM_RANGE_W;
  localparam COUNT_W = `NYK_DM_COUNT_W;
  localparam WAIT_W = `NYK_DM_WAIT_W;

  // QUEUE AND LANE CHOICE
  // The queue has no ready towards the deframer. The sizing leaves a free
  // slot for every block within a few cycles, and the bound checker asserts
  // that the queue never refuses a block and no block waits past the
  // fixed-latency line.
  wire [   LANES-1:0] lane_open;
  wire [   LANES-1:0] start_valid;
  wire [       N-1:0] start_data;
  wire [WEIGHT_W-1:0] start_weight;
  wire [ RATIO_W-1:0] start_ratio;
  wire [  SIZE_W-1:0] start_size;
  wire [  WAIT_W-1:0] start_wait;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  nyk_dm_issue #(
      .LIFT  (LIFT),
      .LANES (LANES),
      .DEPTH (4),
      .WAIT_W(WAIT_W)
  ) u_issue (
      .clk         (clk),
      .rst         (rst),
      .block_valid (block_valid),
      .block_data  (block_data),
      .block_weight(block_weight),
      .block_ready (queue_ready),
      .lane_open   (lane_open),
      .start_valid (start_valid),
      .start_data  (start_data),
      .start_weight(start_weight),
      .start_ratio (start_ratio),
      .start_size  (start_size),
      .start_wait  (start_wait)
  );

  // LANES
  wire [        LANES-1:0] done_valid;
  wire [      LANES*N-1:0] done_upper;
  wire [      LANES*N-1:0] done_carry;
  wire [LANES*RANGE_W-1:0] done_bottom;
  wire [LANES*COUNT_W-1:0] done_drop;
  wire [ LANES*SIZE_W-1:0] done_size;
  wire [        LANES-1:0] done_error;
  wire [ LANES*WAIT_W-1:0] done_wait;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      nyk_dm_dematch_lane #(
          .LIFT      (LIFT),
          .INTERLEAVE(INTERLEAVE),
          .WAIT_W    (WAIT_W)
      ) u_lane (
          .clk         (clk),
          .rst         (rst),
          .start_valid (start_valid[lane]),
          .start_data  (start_data),
          .start_weight(start_weight),
          .start_ratio (start_ratio),
          .start_size  (start_size),
          .start_wait  (start_wait),
          .slot_open   (lane_open[lane]),
          .done_valid  (done_valid[lane]),
          .done_upper  (done_upper[lane*N+:N]),
          .done_carry  (done_carry[lane*N+:N]),
          .done_bottom (done_bottom[lane*RANGE_W+:RANGE_W]),
          .done_drop   (done_drop[lane*COUNT_W+:COUNT_W]),
          .done_size   (done_size[lane*SIZE_W+:SIZE_W]),
          .done_error  (done_error[lane]),
          .done_wait   (done_wait[lane*WAIT_W+:WAIT_W])
      );
    end
  endgenerate

  // MERGE
  // At most one lane finishes in a cycle and the others hold zeros.
  reg     [      N-1:0] merged_upper;
  reg     [      N-1:0] merged_carry;
  reg     [RANGE_W-1:0] merged_bottom;
  reg     [COUNT_W-1:0] merged_drop;
  reg     [ SIZE_W-1:0] merged_size;
  reg     [ WAIT_W-1:0] merged_wait;
  integer               index;

  always @(*) begin
    merged_upper  = {N{1'b0}};
    merged_carry  = {N{1'b0}};
    merged_bottom = {RANGE_W{1'b0}};
    merged_drop   = {COUNT_W{1'b0}};
    merged_size   = {SIZE_W{1'b0}};
    merged_wait   = {WAIT_W{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      merged_upper  = merged_upper | done_upper[index*N+:N];
      merged_carry  = merged_carry | done_carry[index*N+:N];
      merged_bottom = merged_bottom | done_bottom[index*RANGE_W+:RANGE_W];
      merged_drop   = merged_drop | done_drop[index*COUNT_W+:COUNT_W];
      merged_size   = merged_size | done_size[index*SIZE_W+:SIZE_W];
      merged_wait   = merged_wait | done_wait[index*WAIT_W+:WAIT_W];
    end
  end

  // INDEX
  nyk_dm_dematch_index #(
      .LIFT  (LIFT),
      .WAIT_W(WAIT_W)
  ) u_index (
      .clk                (clk),
      .rst                (rst),
      .index_valid        (done_valid != {LANES{1'b0}}),
      .index_upper        (merged_upper),
      .index_carry        (merged_carry),
      .index_bottom       (merged_bottom),
      .index_drop         (merged_drop),
      .index_size         (merged_size),
      .index_error        (done_error != {LANES{1'b0}}),
      .index_wait         (merged_wait),
      .result_valid       (result_valid),
      .result_data        (result_data),
      .result_weight_error(result_weight_error)
  );

endmodule
