// Original and mutated phase unit side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_cpr_phase_miter (
    input wire                        clk,
    input wire                        rst,
    input wire [`NYK_CPR_INDEX_W-1:0] estimate_x,
    input wire [`NYK_CPR_INDEX_W-1:0] estimate_y,
    input wire                        estimate_valid,
    input wire                        correction_valid,
    input wire [ `NYK_CPR_QUAD_W-1:0] correction_x,
    input wire [ `NYK_CPR_QUAD_W-1:0] correction_y,
    input wire                        loop_enable,
    input wire [ `NYK_CPR_GAIN_W-1:0] loop_gain,
    input wire                        frequency_write,
    input wire [ `NYK_CPR_FREQ_W-1:0] frequency_write_data
);

  localparam OUTPUTS_W = 2 * `NYK_CPR_PHASE_W + 2 * `NYK_CPR_QUAD_W + `NYK_CPR_FREQ_W;

  wire [OUTPUTS_W-1:0] gold_outputs;
  wire [OUTPUTS_W-1:0] gate_outputs;

  `define NYK_CPR_PHASE_PORTS(outputs) \
      .clk                 (clk), \
      .rst                 (rst), \
      .estimate_x          (estimate_x), \
      .estimate_y          (estimate_y), \
      .estimate_valid      (estimate_valid), \
      .correction_valid    (correction_valid), \
      .correction_x        (correction_x), \
      .correction_y        (correction_y), \
      .loop_enable         (loop_enable), \
      .loop_gain           (loop_gain), \
      .frequency_write     (frequency_write), \
      .frequency_write_data(frequency_write_data), \
      .phase_x             (outputs[`NYK_CPR_PHASE_W-1:0]), \
      .phase_y             (outputs[2*`NYK_CPR_PHASE_W-1:`NYK_CPR_PHASE_W]), \
      .quadrant_x          (outputs[2*`NYK_CPR_PHASE_W+`NYK_CPR_QUAD_W-1:2*`NYK_CPR_PHASE_W]), \
      .quadrant_y          (outputs[2*`NYK_CPR_PHASE_W+2*`NYK_CPR_QUAD_W-1:2*`NYK_CPR_PHASE_W+`NYK_CPR_QUAD_W]), \
      .frequency           (outputs[OUTPUTS_W-1:2*`NYK_CPR_PHASE_W+2*`NYK_CPR_QUAD_W])

  nyk_cpr_phase gold (`NYK_CPR_PHASE_PORTS(gold_outputs));
  nyk_cpr_phase_mutant gate (`NYK_CPR_PHASE_PORTS(gate_outputs));

  // RESET FIRST
  reg reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (rst);

  // OUTPUTS AGREE
  always @(*) if (reset_seen) assert (gold_outputs == gate_outputs);

  // STATE AGREES
  // Every register but count_reg matches, and count_reg differs only before
  // the first estimate, while started_reg is low and beat_close ignores it.
  always @(*) begin
    if (reset_seen) begin
      assert (gold.started_reg == gate.started_reg);
      assert (gold.phase_x_reg == gate.phase_x_reg);
      assert (gold.phase_y_reg == gate.phase_y_reg);
      assert (gold.reference_load_reg == gate.reference_load_reg);
      assert (gold.close_reg == gate.close_reg);
      assert (gold.quadrant_x_reg == gate.quadrant_x_reg);
      assert (gold.quadrant_y_reg == gate.quadrant_y_reg);
      assert (gold.reference_x_reg == gate.reference_x_reg);
      assert (gold.reference_y_reg == gate.reference_y_reg);
      assert (gold.error_reg == gate.error_reg);
      assert (gold.error_apply_reg == gate.error_apply_reg);
      assert (gold.gain_reg == gate.gain_reg);
      assert (gold.step_reg == gate.step_reg);
      assert (gold.step_apply_reg == gate.step_apply_reg);
      assert (gold.frequency_reg == gate.frequency_reg);
      if (gold.started_reg) assert (gold.count_reg == gate.count_reg);
    end
  end

endmodule
