// Queue, lane starts and the fixed latency of the dematcher.
`include "nyk_defs.vh"

module nyk_dm_dematch_checker #(
    parameter int LIFT = `NYK_LIFT,
    parameter int LANES = 20,
    parameter int INTERLEAVE = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             block_valid,
    input logic             queue_ready,
    input logic [LANES-1:0] lane_open,
    input logic [LANES-1:0] start_valid,
    input logic             result_valid
);

  localparam int N = LIFT / 2;
  localparam int LATENCY = (N - 1) * INTERLEAVE + 9;
  localparam int WAIT_MAX = (1 << `NYK_DM_WAIT_W) - 1;

  a_queue_takes_every_block :
  assert property (@(posedge clk) disable iff ($sampled(rst)) block_valid |-> queue_ready)
  else $error("the dematcher's queue was full when a block came");

  a_one_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $onehot0(start_valid))
  else $error("the dematcher started two blocks in one cycle");

  a_start_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (start_valid & ~lane_open) == '0)
  else $error("a dematcher block started in a lane whose slot was taken");

  // WAIT AND FIXED LATENCY
  // The result is held back only by the cycles up to WAIT_MAX that the
  // block did not wait, so a longer wait would move it.
  int cycle = 0;
  int waiting[$];
  int pending[$];
  int waited;
  int expected;

  always @(posedge clk) begin
    if (rst) begin
      waiting.delete();
      pending.delete();
    end else begin
      if (block_valid) begin
        waiting.push_back(cycle);
        pending.push_back(cycle);
      end
      if (start_valid != '0) begin
        if (waiting.size() == 0) begin
          $error("the dematcher started a block that never came");
        end else begin
          waited = cycle - waiting.pop_front();
          if (waited > WAIT_MAX) $error("a received block waited %0d cycles for a slot", waited);
        end
      end
      if (result_valid) begin
        if (pending.size() == 0) begin
          $error("a dematcher result came for no block");
        end else begin
          expected = pending.pop_front() + LATENCY;
          if (cycle != expected)
            $error("a dematcher result came in cycle %0d, not %0d", cycle, expected);
        end
      end
    end
    cycle++;
  end

endmodule
