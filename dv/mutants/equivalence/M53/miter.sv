// Original and mutated header matcher side by side, from one start state, on the same inputs.
`include "nyk_defs.vh"

module nyk_cpr_frame_match_miter (
    input wire                        clk,
    input wire                        rst,
    input wire [ `NYK_CPR_BEAT_W-1:0] rot_data,
    input wire                        rot_valid,
    input wire [`NYK_CPR_LEVEL_W-1:0] level
);

  localparam DIST_W = 3;
  localparam [DIST_W-1:0] DIST_NONE = {DIST_W{1'b1}};
  localparam OUTPUTS_W = 2 * `NYK_CPR_WORD_SOFT_W + 4 * `NYK_CPR_QUAD_W + 1 + 2 + 12 +
      4 * `NYK_CPR_QUAD_W + 2 * `NYK_CPR_AGE_W;

  wire [OUTPUTS_W-1:0] gold_outputs;
  wire [OUTPUTS_W-1:0] gate_outputs;
  wire [3:0] gold_fill;
  wire [3:0] gate_fill;

  `define NYK_CPR_MATCH_PORTS(outputs, fill_bits) \
      .clk           (clk), \
      .rst           (rst), \
      .rot_data      (rot_data), \
      .rot_valid     (rot_valid), \
      .level         (level), \
      .word_soft     (outputs[0+:2*`NYK_CPR_WORD_SOFT_W]), \
      .word_turns    (outputs[2*`NYK_CPR_WORD_SOFT_W+:4*`NYK_CPR_QUAD_W]), \
      .beat_valid    (outputs[2*`NYK_CPR_WORD_SOFT_W+4*`NYK_CPR_QUAD_W]), \
      .position_ready(outputs[2*`NYK_CPR_WORD_SOFT_W+4*`NYK_CPR_QUAD_W+1+:2]), \
      .distance      (outputs[2*`NYK_CPR_WORD_SOFT_W+4*`NYK_CPR_QUAD_W+3+:12]), \
      .turns         (outputs[2*`NYK_CPR_WORD_SOFT_W+4*`NYK_CPR_QUAD_W+15+:4*`NYK_CPR_QUAD_W]), \
      .fill          (fill_bits), \
      .position_age  (outputs[OUTPUTS_W-2*`NYK_CPR_AGE_W+:2*`NYK_CPR_AGE_W])

  nyk_cpr_frame_match gold (`NYK_CPR_MATCH_PORTS(gold_outputs, gold_fill));
  nyk_cpr_frame_match_mutant gate (`NYK_CPR_MATCH_PORTS(gate_outputs, gate_fill));

  // SAME START
  // Many registers have no reset. Any start state of the mutant is also one
  // the original can take, so both start from the same values.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // The fill bits agree wherever a distance is found
  function fill_agrees;
    input [4*DIST_W-1:0] distance;
    input [3:0] gold_bits;
    input [3:0] gate_bits;
    integer index;
    begin
      fill_agrees = 1'b1;
      for (index = 0; index < 4; index = index + 1) begin
        if (distance[DIST_W*index+:DIST_W] != DIST_NONE && gold_bits[index] != gate_bits[index]) begin
          fill_agrees = 1'b0;
        end
      end
    end
  endfunction

  wire state_agrees =
      gold.age_reg == gate.age_reg && gold.age_2_reg == gate.age_2_reg &&
      gold.age_3_reg == gate.age_3_reg && gold.age_4_reg == gate.age_4_reg &&
      gold.age_5_reg == gate.age_5_reg && gold.position_age == gate.position_age &&
      gold.beat_valid == gate.beat_valid && gold.count_3_reg == gate.count_3_reg &&
      gold.distance == gate.distance && gold.distance_4_reg == gate.distance_4_reg &&
      gold.distance_5_reg == gate.distance_5_reg && gold.filled_reg == gate.filled_reg &&
      gold.hard_history_reg == gate.hard_history_reg && gold.parts_2_reg == gate.parts_2_reg &&
      gold.position_ready == gate.position_ready && gold.ready_2_reg == gate.ready_2_reg &&
      gold.ready_3_reg == gate.ready_3_reg && gold.ready_4_reg == gate.ready_4_reg &&
      gold.ready_5_reg == gate.ready_5_reg && gold.soft_history_reg == gate.soft_history_reg &&
      gold.turns == gate.turns && gold.turns_4_reg == gate.turns_4_reg &&
      gold.turns_5_reg == gate.turns_5_reg && gold.valid_1_reg == gate.valid_1_reg &&
      gold.valid_2_reg == gate.valid_2_reg && gold.valid_3_reg == gate.valid_3_reg &&
      gold.valid_4_reg == gate.valid_4_reg && gold.valid_5_reg == gate.valid_5_reg &&
      gold.word_soft == gate.word_soft;

  wire fill_state_agrees =
      fill_agrees(gold.distance_4_reg, gold.fill_4_reg, gate.fill_4_reg) &&
      fill_agrees(gold.distance_5_reg, gold.fill_5_reg, gate.fill_5_reg) &&
      fill_agrees(gold.distance, gold.fill, gate.fill);

  always @(*) begin
    if (!started) begin
      assume (state_agrees);
      assume (gold.fill_4_reg == gate.fill_4_reg);
      assume (gold.fill_5_reg == gate.fill_5_reg);
      assume (gold.fill == gate.fill);
    end
  end

  // OUTPUTS AGREE
  // The tracker reads fill only with a distance at or below the threshold,
  // which is never above the specification's maximum of 6.
  always @(*) begin
    assert (gold_outputs == gate_outputs);
    assert (fill_agrees(gold.distance, gold_fill, gate_fill));
  end

  // STATE AGREES
  always @(*) begin
    assert (state_agrees);
    assert (fill_state_agrees);
  end

endmodule
