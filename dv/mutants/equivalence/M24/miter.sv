// Original and mutated lock tracker side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_sync_tracker_miter #(
    parameter LIFT  = 32,
    parameter SEQ_W = 12
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             result_valid,
    input  wire [SEQ_W-1:0] result_seq,
    input  wire             lock_good,
    input  wire             lock_fill,
    input  wire             lock_cw_valid,
    input  wire [     13:0] lock_cw,
    input  wire             first_valid,
    input  wire [      3:0] first_offset,
    input  wire [     13:0] first_cw,
    input  wire             after_valid,
    input  wire [      3:0] after_offset,
    input  wire [     13:0] after_cw,
    output wire             differ
);

  localparam RATE_W = `NYK_RATE_W;
  localparam START_W = 1 + SEQ_W + 1 + 1;
  localparam STATUS_W = 4 + 2 + 8 + 2 + 1 + RATE_W + RATE_W + 4;

  wire                gold_start_valid;
  wire [ START_W-1:0] gold_start;
  wire [STATUS_W-1:0] gold_status;
  wire                gate_start_valid;
  wire [ START_W-1:0] gate_start;
  wire [STATUS_W-1:0] gate_status;

  `define NYK_TRACKER_PORTS(side) \
      .clk              (clk), \
      .rst              (rst), \
      .result_valid     (result_valid), \
      .result_seq       (result_seq), \
      .lock_good        (lock_good), \
      .lock_fill        (lock_fill), \
      .lock_cw_valid    (lock_cw_valid), \
      .lock_cw          (lock_cw), \
      .first_valid      (first_valid), \
      .first_offset     (first_offset), \
      .first_cw         (first_cw), \
      .after_valid      (after_valid), \
      .after_offset     (after_offset), \
      .after_cw         (after_cw), \
      .lock_offset      (side``_status[3:0]), \
      .start_valid      (side``_start_valid), \
      .start_lane       (side``_start[START_W-1]), \
      .start_seq        (side``_start[START_W-2-:SEQ_W]), \
      .start_fill       (side``_start[1]), \
      .start_abort      (side``_start[0]), \
      .decide_valid     (side``_status[5:4]), \
      .decide_rate      (side``_status[13:6]), \
      .drop_valid       (side``_status[15:14]), \
      .rx_locked        (side``_status[16]), \
      .rx_rate          (side``_status[17+:RATE_W]), \
      .peer_request     (side``_status[17+RATE_W+:RATE_W]), \
      .ev_cw_failed     (side``_status[17+2*RATE_W]), \
      .ev_header_missed (side``_status[18+2*RATE_W]), \
      .ev_lock_lost     (side``_status[19+2*RATE_W]), \
      .ev_rx_rate_change(side``_status[20+2*RATE_W])

  nyk_sync_tracker #(
      .LIFT (LIFT),
      .SEQ_W(SEQ_W)
  ) gold (
      `NYK_TRACKER_PORTS(gold)
  );
  nyk_sync_tracker_mutant #(
      .LIFT (LIFT),
      .SEQ_W(SEQ_W)
  ) gate (
      `NYK_TRACKER_PORTS(gate)
  );

  // RESET FIRST
  reg reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (rst);

  // OUTPUTS AGREE
  // The start command fields are not reset and are compared only with start_valid.
  assign differ = reset_seen && (gold_status != gate_status ||
      gold_start_valid != gate_start_valid || gold_start_valid && gold_start != gate_start);
  always @(*) assert (!differ);

  // STATE AGREES
  // Every reset register but heard_second_reg matches, and heard_second_reg
  // differs only while its valid bit is clear. The start command words are not
  // reset and become equal within the induction depth.
  always @(*) begin
    if (reset_seen) begin
      assert (gold.lock_state_reg == gate.lock_state_reg);
      assert (gold.good_count_reg == gate.good_count_reg);
      assert (gold.miss_count_reg == gate.miss_count_reg);
      assert (gold.lock_offset_reg == gate.lock_offset_reg);
      assert (gold.header_seq_reg == gate.header_seq_reg);
      assert (gold.current_reg == gate.current_reg);
      assert (gold.next_reg == gate.next_reg);
      assert (gold.countdown_reg == gate.countdown_reg);
      assert (gold.heard_valid_reg == gate.heard_valid_reg);
      assert (gold.heard_first_reg == gate.heard_first_reg);
      assert (gold.rx_rate_reg == gate.rx_rate_reg);
      assert (gold.lane_reg == gate.lane_reg);
      assert (gold.search_reg == gate.search_reg);
      assert (gold.search_confirmed_reg == gate.search_confirmed_reg);
      assert (gold.search_rate_reg == gate.search_rate_reg);
      assert (gold.search_seq_reg == gate.search_seq_reg);
      assert (gold.search_expected_reg == gate.search_expected_reg);
      assert (gold.search_cw_valid_reg == gate.search_cw_valid_reg);
      assert (gold.search_cw_reg == gate.search_cw_reg);
      assert (gold.tentative_reg == gate.tentative_reg);
      assert (gold.tentative_rate_reg == gate.tentative_rate_reg);
      assert (gold.tentative_good_reg == gate.tentative_good_reg);
      assert (gold.tentative_seq_reg == gate.tentative_seq_reg);
      assert (gold.tentative_fill_reg == gate.tentative_fill_reg);
      assert (gold.tentative_cw_valid_reg == gate.tentative_cw_valid_reg);
      assert (gold.tentative_cw_reg == gate.tentative_cw_reg);
      assert (gold.spare_valid_reg == gate.spare_valid_reg);
      assert (gold.spare_seq_reg == gate.spare_seq_reg);
      assert (gold.spare_offset_reg == gate.spare_offset_reg);
      assert (gold.spare_cw_reg == gate.spare_cw_reg);
      assert (gold.u_request.value_reg == gate.u_request.value_reg);
      assert (gold.u_request.repeats_reg == gate.u_request.repeats_reg);
      assert (gold.u_request.peer_request_reg == gate.u_request.peer_request_reg);
      assert (gold.u_start.start_now_reg == gate.u_start.start_now_reg);
      assert (gold.u_start.late_valid_reg == gate.u_start.late_valid_reg);
      assert (gold.u_start.late_pointer_reg == gate.u_start.late_pointer_reg);
      if (gold.heard_second_reg != gate.heard_second_reg) assert (!gold.heard_valid_reg[1]);
    end
  end

endmodule
