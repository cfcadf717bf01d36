// Original and mutated receive deframer side by side, from one start state, on the same inputs.
`include "nyk_defs.vh"

module nyk_dm_deframe_miter #(
    parameter LIFT = 256
) (
    input wire                         clk,
    input wire                         rst,
    input wire [      `NYK_INFO_W-1:0] s_info_tdata,
    input wire                         s_info_tvalid,
    input wire                         s_info_tlast,
    input wire [     `NYK_TUSER_W-1:0] s_info_tuser,
    input wire                         rx_enable,
    input wire [ `NYK_DM_WEIGHT_W-1:0] rx_weight,
    input wire [  `NYK_DM_GUARD_W-1:0] rx_guard,
    input wire                         raw_read_enable,
    input wire                         raw_read_buffer,
    input wire [$clog2(3*LIFT/8)-1:0]  raw_read_addr,
    input wire                         buffer_free,
    input wire                         buffer_index
);

  localparam INFO_W = `NYK_INFO_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam BLOCK_W = `NYK_DM_BLOCK_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam BEAT_W = $clog2(3 * LIFT / 8);
  localparam [BEAT_W-1:0] BLOCK_END = 7 * LIFT / 32;
  localparam OUTPUTS_W = 1 + LIFT / 2 + WEIGHT_W + 2 + WEIGHT_W + 2 + BLOCK_W + 1 + WEIGHT_W +
      2 + RATE_W + 1 + INFO_W + 2 + WEIGHT_W + 1;

  wire [OUTPUTS_W-1:0] gold_outputs;
  wire [OUTPUTS_W-1:0] gate_outputs;

  `define NYK_DEFRAME_PORTS(outputs) \
      .clk                (clk), \
      .rst                (rst), \
      .s_info_tdata       (s_info_tdata), \
      .s_info_tvalid      (s_info_tvalid), \
      .s_info_tlast       (s_info_tlast), \
      .s_info_tuser       (s_info_tuser), \
      .rx_enable          (rx_enable), \
      .rx_weight          (rx_weight), \
      .rx_guard           (rx_guard), \
      .raw_read_enable    (raw_read_enable), \
      .raw_read_buffer    (raw_read_buffer), \
      .raw_read_addr      (raw_read_addr), \
      .buffer_free        (buffer_free), \
      .buffer_index       (buffer_index), \
      .block_valid        (outputs[0]), \
      .block_data         (outputs[1+:LIFT/2]), \
      .block_weight       (outputs[1+LIFT/2+:WEIGHT_W]), \
      .store_valid        (outputs[1+LIFT/2+WEIGHT_W]), \
      .store_buffer       (outputs[2+LIFT/2+WEIGHT_W]), \
      .store_weight       (outputs[3+LIFT/2+WEIGHT_W+:WEIGHT_W]), \
      .abort_valid        (outputs[3+LIFT/2+2*WEIGHT_W]), \
      .abort_buffer       (outputs[4+LIFT/2+2*WEIGHT_W]), \
      .abort_blocks       (outputs[5+LIFT/2+2*WEIGHT_W+:BLOCK_W]), \
      .frame_valid        (outputs[5+LIFT/2+2*WEIGHT_W+BLOCK_W]), \
      .frame_weight       (outputs[6+LIFT/2+2*WEIGHT_W+BLOCK_W+:WEIGHT_W]), \
      .frame_change       (outputs[6+LIFT/2+3*WEIGHT_W+BLOCK_W]), \
      .frame_uncorrectable(outputs[7+LIFT/2+3*WEIGHT_W+BLOCK_W]), \
      .frame_rate         (outputs[8+LIFT/2+3*WEIGHT_W+BLOCK_W+:RATE_W]), \
      .frame_buffer       (outputs[8+LIFT/2+3*WEIGHT_W+BLOCK_W+RATE_W]), \
      .raw_read_data      (outputs[9+LIFT/2+3*WEIGHT_W+BLOCK_W+RATE_W+:INFO_W]), \
      .rx_framing_error   (outputs[9+LIFT/2+3*WEIGHT_W+BLOCK_W+RATE_W+INFO_W]), \
      .rx_frame_begin     (outputs[10+LIFT/2+3*WEIGHT_W+BLOCK_W+RATE_W+INFO_W]), \
      .rx_begin_weight    (outputs[11+LIFT/2+3*WEIGHT_W+BLOCK_W+RATE_W+INFO_W+:WEIGHT_W]), \
      .rx_busy            (outputs[11+LIFT/2+4*WEIGHT_W+BLOCK_W+RATE_W+INFO_W])

  nyk_dm_deframe #(
      .LIFT(LIFT)
  ) gold (
      `NYK_DEFRAME_PORTS(gold_outputs)
  );
  nyk_dm_deframe_mutant #(
      .LIFT(LIFT)
  ) gate (
      `NYK_DEFRAME_PORTS(gate_outputs)
  );

  // SAME START
  // Most registers of the block path have no reset. Any start state of the
  // mutant is also one the original can take, so both start from the same
  // values.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  wire state_agrees =
      gold.in_frame_reg == gate.in_frame_reg && gold.discard_reg == gate.discard_reg &&
      gold.beat_reg == gate.beat_reg && gold.enabled_reg == gate.enabled_reg &&
      gold.stored_reg == gate.stored_reg && gold.buffer_reg == gate.buffer_reg &&
      gold.weight_reg == gate.weight_reg && gold.change_reg == gate.change_reg &&
      gold.held_reg == gate.held_reg && gold.pending_reg == gate.pending_reg &&
      gold.blocks_reg == gate.blocks_reg && gold.seen_reg == gate.seen_reg &&
      gold.previous_reg == gate.previous_reg && gold.guard_left_reg == gate.guard_left_reg &&
      gold.busy_reg == gate.busy_reg &&
      gold.g_two_beats.valid_reg == gate.g_two_beats.valid_reg &&
      gold.g_two_beats.data_reg == gate.g_two_beats.data_reg &&
      gold.g_two_beats.weight_out_reg == gate.g_two_beats.weight_out_reg &&
      gold.store_valid_reg == gate.store_valid_reg &&
      gold.store_buffer_reg == gate.store_buffer_reg &&
      gold.store_weight_reg == gate.store_weight_reg &&
      gold.abort_valid_reg == gate.abort_valid_reg &&
      gold.abort_buffer_reg == gate.abort_buffer_reg &&
      gold.abort_blocks_reg == gate.abort_blocks_reg &&
      gold.frame_valid_reg == gate.frame_valid_reg &&
      gold.frame_weight_reg == gate.frame_weight_reg &&
      gold.frame_change_reg == gate.frame_change_reg &&
      gold.frame_uncorrectable_reg == gate.frame_uncorrectable_reg &&
      gold.frame_rate_reg == gate.frame_rate_reg &&
      gold.frame_buffer_reg == gate.frame_buffer_reg;

  // The held low beat is read only by the odd beat that completes a block,
  // which comes in the cycle after the even beat of the same block. The next
  // beat completes a block when the frame is stored, shaped and inside its
  // block region at an odd beat.
  wire low_read_next = gold.in_frame_reg & gold.beat_reg[0] & gold.stored_reg &
      (gold.weight_reg != {WEIGHT_W{1'b0}}) & (gold.beat_reg < BLOCK_END);
  wire low_agrees = gold.g_two_beats.low_beat_reg == gate.g_two_beats.low_beat_reg;

  always @(*) begin
    if (!started) begin
      assume (state_agrees);
      assume (low_agrees);
    end
  end

  // FRAME STORE REQUESTS
  // Both frame stores read one free word (see the script), which stands for
  // their contents only while both take the same writes.
  wire store_requests_agree =
      gold.stored_beat == gate.stored_beat &&
      (!gold.stored_beat ||
       (gold.frame_buffer_now == gate.frame_buffer_now && gold.beat_index == gate.beat_index));

  // OUTPUTS, STATE AND STORE REQUESTS AGREE
  always @(*) begin
    assert (gold_outputs == gate_outputs);
    assert (state_agrees);
    assert (store_requests_agree);
    if (low_read_next) assert (low_agrees);
  end

`ifdef LOW_DIFFERENCE
  // The mutant's low beat does differ (M64_differs.sby)
  always @(*) begin
    if (started) cover (!low_agrees);
  end
`endif

endmodule
