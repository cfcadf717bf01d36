// Doublings that bring a range of the recursion back to 2048 or more.
`include "nyk_defs.vh"

module nyk_dm_normalize (
    input  wire [`NYK_DM_RANGE_W:0] range_value,   // 1..4096
    output reg  [              3:0] shift,
    output wire [`NYK_DM_RANGE_W:0] range_shifted
);

  localparam RANGE_W = `NYK_DM_RANGE_W;

  integer position;

  always @(*) begin
    shift = 4'd0;
    for (position = 0; position < RANGE_W - 1; position = position + 1) begin
      if (range_value[position]) shift = RANGE_W[3:0] - 4'd1 - position[3:0];
    end
    if (range_value[RANGE_W:RANGE_W-1] != 2'b00) shift = 4'd0;
  end

  assign range_shifted = range_value << shift;

endmodule
