// Original and mutated dematcher index unit side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_dm_dematch_index_miter (
    input wire                       clk,
    input wire                       rst,
    input wire                       index_valid,
    input wire [    `NYK_LIFT/2-1:0] index_upper,
    input wire [    `NYK_LIFT/2-1:0] index_carry,
    input wire [`NYK_DM_RANGE_W-1:0] index_bottom,
    input wire [`NYK_DM_COUNT_W-1:0] index_drop,
    input wire [ `NYK_DM_SIZE_W-1:0] index_size,
    input wire                       index_error,
    input wire [ `NYK_DM_WAIT_W-1:0] index_wait
);

  localparam LIFT = `NYK_LIFT;
  localparam N = LIFT / 2;
  localparam WAIT_W = `NYK_DM_WAIT_W;
  localparam MAX_WAIT = (1 << WAIT_W) - 1;

  wire         gold_valid;
  wire [N-1:0] gold_data;
  wire         gold_error;
  wire         gate_valid;
  wire [N-1:0] gate_data;
  wire         gate_error;

  `define NYK_DM_INDEX_PORTS(valid, data, error) \
      .clk                (clk), \
      .rst                (rst), \
      .index_valid        (index_valid), \
      .index_upper        (index_upper), \
      .index_carry        (index_carry), \
      .index_bottom       (index_bottom), \
      .index_drop         (index_drop), \
      .index_size         (index_size), \
      .index_error        (index_error), \
      .index_wait         (index_wait), \
      .result_valid       (valid), \
      .result_data        (data), \
      .result_weight_error(error)

  nyk_dm_dematch_index #(
      .LIFT  (LIFT),
      .WAIT_W(WAIT_W)
  ) gold (
      `NYK_DM_INDEX_PORTS(gold_valid, gold_data, gold_error)
  );

  nyk_dm_dematch_index_mutant #(
      .LIFT  (LIFT),
      .WAIT_W(WAIT_W)
  ) gate (
      `NYK_DM_INDEX_PORTS(gate_valid, gate_data, gate_error)
  );

  // RESET FIRST
  // The input and sum registers have no reset. Both copies load them from
  // the same inputs on every edge, so they agree from the first and the
  // second cycle after the reset on.
  reg reset_seen = 1'b0;
  reg inputs_taken = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    inputs_taken <= reset_seen;
  end
  always @(*) if (!reset_seen) assume (rst);

`ifdef PORT_DIFFERENCE
  // The data output differs while result_valid is low after reset.
  always @(*) if (reset_seen) cover (gold_data != gate_data);
`else
  // OUTPUTS AGREE WHERE THEY ARE READ
  // nyk_dm_out takes result_data only with take_result, which is
  // result_valid & head_valid, and the packer uses it only in stages
  // qualified by that strobe.
  always @(*) begin
    if (reset_seen) begin
      assert (gold_valid == gate_valid);
      assert (gold_error == gate_error);
      if (gold_valid) assert (gold_data == gate_data);
    end
  end

  // STATE AGREES
  always @(*) begin
    if (reset_seen) begin
      assert (gold.in_valid_reg == gate.in_valid_reg);
      assert (gold.sum_valid_reg == gate.sum_valid_reg);
      assert (gold.line_valid_reg == gate.line_valid_reg);
      assert (gold.line_error_reg == gate.line_error_reg);
      assert (gold.in_upper_reg == gate.in_upper_reg);
      assert (gold.in_carry_reg == gate.in_carry_reg);
      assert (gold.in_bottom_reg == gate.in_bottom_reg);
      assert (gold.in_drop_reg == gate.in_drop_reg);
      assert (gold.in_size_reg == gate.in_size_reg);
      assert (gold.in_error_reg == gate.in_error_reg);
      assert (gold.in_wait_reg == gate.in_wait_reg);
    end
    if (inputs_taken) begin
      assert (gold.sums_without_reg == gate.sums_without_reg);
      assert (gold.sums_with_reg == gate.sums_with_reg);
      assert (gold.sum_drop_reg == gate.sum_drop_reg);
      assert (gold.sum_mask_reg == gate.sum_mask_reg);
      assert (gold.sum_error_reg == gate.sum_error_reg);
      assert (gold.sum_wait_reg == gate.sum_wait_reg);
    end
  end

  // The mutated line entries agree wherever they hold a result
  genvar slot;
  generate
    for (slot = 0; slot <= MAX_WAIT; slot = slot + 1) begin : g_slot
      always @(*) begin
        if (reset_seen && gold.line_valid_reg[slot]) begin
          assert (gold.line_data_reg[slot] == gate.line_data_reg[slot]);
        end
      end
    end
  endgenerate
`endif

endmodule
