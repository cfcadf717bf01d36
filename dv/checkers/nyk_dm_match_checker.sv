// Lane starts and the fixed latency of the matcher.
`include "nyk_defs.vh"

module nyk_dm_match_checker #(
    parameter int LIFT = `NYK_LIFT,
    parameter int LANES = 10,
    parameter int INTERLEAVE = 4
) (
    input logic             clk,
    input logic             rst,
    input logic [LANES-1:0] lane_open,
    input logic [LANES-1:0] start_valid,
    input logic             match_valid
);

  localparam int N = LIFT / 2;
  localparam int LATENCY = (N - 1) * INTERLEAVE + 5;

  a_one_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $onehot0(start_valid))
  else $error("the matcher started two blocks in one cycle");

  a_start_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (start_valid & ~lane_open) == '0)
  else $error("a matcher block started in a lane whose slot was taken");

  // FIXED LATENCY
  int cycle = 0;
  int started[$];
  int expected;

  always @(posedge clk) begin
    if (rst) begin
      started.delete();
    end else begin
      if (start_valid != '0) started.push_back(cycle);
      if (match_valid) begin
        if (started.size() == 0) begin
          $error("a matcher block left that never started");
        end else begin
          expected = started.pop_front() + LATENCY;
          if (cycle != expected)
            $error("a matcher block left in cycle %0d, not %0d", cycle, expected);
        end
      end
    end
    cycle++;
  end

endmodule
