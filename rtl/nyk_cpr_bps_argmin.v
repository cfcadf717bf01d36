// Pipelined search for the test phase with the smallest window sum, lowest index on a tie.
`include "nyk_defs.vh"

module nyk_cpr_bps_argmin #(
    parameter PHASES = `NYK_CPR_TEST_PHASES
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [PHASES*`NYK_CPR_SUM_W-1:0] window_sum,     // held in c+23, phase b at 14b
    input  wire                             window_valid,   // held in c+23
    output wire [     `NYK_CPR_INDEX_W-1:0] estimate,       // held in c+27
    output wire                             estimate_valid
);

  localparam SUM_W = `NYK_CPR_SUM_W;
  localparam INDEX_W = `NYK_CPR_INDEX_W;
  localparam LEVELS = levels(PHASES);

  integer node;
  integer leaf;

  // Depth of the tree, whose leaves are the phases
  function integer levels;
    input integer count;
    integer width;
    begin
      levels = 0;
      for (width = 1; width < count; width = width * 2) levels = levels + 1;
    end
  endfunction

  // COMPARATOR TREE
  // Node n keeps the smaller of nodes 2n and 2n+1, and nodes PHASES and up
  // are the inputs, so every level of the tree is one register stage.
  reg [SUM_W-1:0] child_sum[2:2*PHASES-1];
  reg [INDEX_W-1:0] child_index[2:2*PHASES-1];
  reg [SUM_W-1:0] node_sum_reg[1:PHASES-1];
  reg [INDEX_W-1:0] node_index_reg[1:PHASES-1];

  always @(*) begin
    for (node = 2; node < 2 * PHASES; node = node + 1) begin
      if (node < PHASES) begin
        child_sum[node]   = node_sum_reg[node];
        child_index[node] = node_index_reg[node];
      end else begin
        leaf = node - PHASES;
        child_sum[node] = window_sum[leaf*SUM_W+:SUM_W];
        child_index[node] = leaf[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    for (node = 1; node < PHASES; node = node + 1) begin
      if (child_sum[2*node+1] < child_sum[2*node]) begin
        node_sum_reg[node]   <= child_sum[2*node+1];
        node_index_reg[node] <= child_index[2*node+1];
      end else begin
        node_sum_reg[node]   <= child_sum[2*node];
        node_index_reg[node] <= child_index[2*node];
      end
    end
  end

  // VALID
  reg [LEVELS-1:0] valid_line_reg;

  always @(posedge clk) begin
    if (rst) valid_line_reg <= {LEVELS{1'b0}};
    else valid_line_reg <= {valid_line_reg[LEVELS-2:0], window_valid};
  end

  assign estimate       = node_index_reg[1];
  assign estimate_valid = valid_line_reg[LEVELS-1];

endmodule
