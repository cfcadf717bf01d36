// Block queue of the matcher or dematcher, and the lane slot each block starts in.
`include "nyk_defs.vh"

module nyk_dm_issue #(
    parameter LIFT   = `NYK_LIFT,
    parameter LANES  = 10,
    parameter DEPTH  = 2,
    parameter WAIT_W = 3
) (
    input wire clk,
    input wire rst,

    // BLOCKS IN
    input  wire                        block_valid,
    input  wire [          LIFT/2-1:0] block_data,
    input  wire [`NYK_DM_WEIGHT_W-1:0] block_weight,
    output wire                        block_ready,   // the queue has room

    // LANE SLOTS
    input  wire [           LANES-1:0] lane_open,     // the slot at a lane's entry is free
    output wire [           LANES-1:0] start_valid,   // one-hot
    output wire [          LIFT/2-1:0] start_data,
    output wire [`NYK_DM_WEIGHT_W-1:0] start_weight,
    output wire [ `NYK_DM_RATIO_W-1:0] start_ratio,   // split ratio of the first step
    output wire [  `NYK_DM_SIZE_W-1:0] start_size,
    output wire [          WAIT_W-1:0] start_wait     // cycles since block_valid
);

  localparam N = LIFT / 2;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam RATIO_W = `NYK_DM_RATIO_W;
  localparam SIZE_W = `NYK_DM_SIZE_W;
  localparam COUNT_W = `NYK_DM_COUNT_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam PRODUCT_W = COUNT_W + RATIO_W;
  localparam [RATIO_W-1:0] INVERSE_N = ((1 << (RATIO_W + 1)) + N) / (2 * N);
  localparam [COUNT_W:0] BLOCK_N_WIDE = N;
  localparam [COUNT_W-1:0] BLOCK_N = BLOCK_N_WIDE[COUNT_W-1:0];

  generate
    if ((1 << PTR_W) != DEPTH) begin : g_depth_check
      nyk_dm_issue_depth_must_be_a_power_of_two u_depth_check ();
    end
  endgenerate

  // FIRST STEP
  wire [SIZE_W-1:0] size;

  nyk_dm_size_table #(
      .LIFT(LIFT)
  ) u_size (
      .weight(block_weight),
      .size  (size)
  );

  wire [  COUNT_W-1:0] zeros_left = BLOCK_N - {1'b0, block_weight};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] ratio_product = zeros_left * INVERSE_N;
  /* verilator lint_on UNUSEDSIGNAL */

  // QUEUE
  reg  [        N-1:0] data_reg                                         [0:DEPTH-1];
  reg  [ WEIGHT_W-1:0] weight_reg                                       [0:DEPTH-1];
  reg  [  RATIO_W-1:0] ratio_reg                                        [0:DEPTH-1];
  reg  [   SIZE_W-1:0] size_reg                                         [0:DEPTH-1];
  reg  [   WAIT_W-1:0] wait_reg                                         [0:DEPTH-1];
  reg  [    PTR_W-1:0] head_reg;
  reg  [    PTR_W-1:0] tail_reg;
  reg  [      PTR_W:0] count_reg;

  // A block that finds the queue empty and a lane open starts at once.
  wire                 head_valid = (count_reg != {(PTR_W + 1) {1'b0}});
  wire                 any_open = (lane_open != {LANES{1'b0}});
  wire                 pop = head_valid && any_open;
  wire                 direct = !head_valid && block_valid && any_open;
  wire                 push = block_valid && block_ready && !direct;

  assign block_ready = (count_reg != DEPTH[PTR_W:0]);

  integer entry;

  always @(posedge clk) begin
    if (push) begin
      data_reg[tail_reg]   <= block_data;
      weight_reg[tail_reg] <= block_weight;
      ratio_reg[tail_reg]  <= ratio_product[RATIO_W-1:0];
      size_reg[tail_reg]   <= size;
    end
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (push && tail_reg == entry[PTR_W-1:0]) wait_reg[entry] <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      else if (wait_reg[entry] != {WAIT_W{1'b1}}) wait_reg[entry] <= wait_reg[entry] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) tail_reg <= tail_reg + 1'b1;
      if (pop) head_reg <= head_reg + 1'b1;
      count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
    end
  end

  // LANE CHOICE
  // Lanes take blocks in turn: the first open lane above the last one used,
  // else the lowest open lane. Every block then spends the same cycles in
  // its lane, so blocks leave in queue order.
  reg  [LANES-1:0] above_reg;
  wire [LANES-1:0] open_above = lane_open & above_reg;
  wire [LANES-1:0] candidates = (open_above != {LANES{1'b0}}) ? open_above : lane_open;
  wire [LANES-1:0] first_open = candidates & (~candidates + 1'b1);

  always @(posedge clk) begin
    if (rst) above_reg <= {LANES{1'b1}};
    else if (pop || direct) above_reg <= ~(({first_open[LANES-2:0], 1'b0}) - 1'b1);
  end

  assign start_valid  = (head_valid || block_valid) ? first_open : {LANES{1'b0}};
  assign start_data   = head_valid ? data_reg[head_reg] : block_data;
  assign start_weight = head_valid ? weight_reg[head_reg] : block_weight;
  assign start_ratio  = head_valid ? ratio_reg[head_reg] : ratio_product[RATIO_W-1:0];
  assign start_size   = head_valid ? size_reg[head_reg] : size;
  assign start_wait   = head_valid ? wait_reg[head_reg] : {WAIT_W{1'b0}};

endmodule
