// Slot use and the carry vector of a dematcher lane.
`include "nyk_defs.vh"

module nyk_dm_dematch_lane_checker #(
    parameter int LIFT = `NYK_LIFT
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     start_valid,
    input logic                     slot_open,
    input logic                     c_valid_reg,
    input logic [       LIFT/2-1:0] c_carry_reg,
    input logic [`NYK_DM_RANGE_W:0] bottom_sum
);

  a_start_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) start_valid |-> slot_open)
  else $error("a block started in a taken slot of a dematcher lane");

  // A carry out of the bottom register lands in the lowest bit of the carry
  // vector, which must be clear then.
  a_carry_free :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) c_valid_reg && bottom_sum[`NYK_DM_RANGE_W] |-> !c_carry_reg[0])
  else $error("a second carry met the lowest bit of a lane's carry vector");

endmodule
