// Assertions bound into the transmit encoder.
`include "nyk_defs.vh"

module nyk_enc_checker #(
    parameter LIFT = `NYK_LIFT
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`NYK_INFO_W-1:0] s_info_tdata,
    input wire                   s_info_tvalid,
    input wire                   s_info_tready,
    input wire                   s_info_tlast,
    input wire                   s_info_tuser,
    input wire                   m_code_valid,
    input wire                   ev_frame_sent,
    input wire                   ev_fill_sent,
    input wire                   ev_framing_error,
    // Buffer state
    input wire [            2:0] slot_state_0,
    input wire [            2:0] slot_state_1,
    input wire                   input_wr_enable,
    input wire [            5:0] input_wr_addr,
    input wire                   engine_info_rd,
    input wire [            5:0] engine_info_addr,
    input wire                   engine_slot,
    input wire                   engine_active,
    input wire                   engine_timer_end,
    input wire [            3:0] engine_phase,
    input wire [            3:0] engine_pivot_present,
    input wire [            7:0] engine_pivot_shift_0,
    input wire [            7:0] engine_pivot_shift_1,
    input wire [            7:0] engine_pivot_shift_2,
    input wire [            7:0] engine_pivot_shift_3,
    input wire                   engine_core_issue,
    input wire                   engine_edge_used,
    input wire [            5:0] engine_edge_column,
    input wire [            7:0] engine_edge_shift,
    input wire [            3:0] engine_row,
    input wire [            3:0] engine_row_pairs,
    input wire                   parity_wr_enable,
    input wire [            4:0] parity_wr_addr,
    input wire                   line_info_rd,
    input wire                   line_parity_rd,
    input wire                   line_frame_slot,
    input wire                   line_frame_fill,
    input wire                   line_frame_shaped,
    input wire [            5:0] line_info_addr,
    input wire [            4:0] line_parity_addr,
    // Control word of the frame on the line
    input wire [`NYK_RATE_W-1:0] frame_current,
    input wire [`NYK_RATE_W-1:0] frame_next,
    input wire [            1:0] frame_countdown,
    input wire                   frame_pending
);

  localparam WORD_W = (LIFT < 64) ? 64 : LIFT;
  localparam INFO_WORDS = 24 * LIFT / WORD_W;
  localparam PARITY_COLS = 12;
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_ENCODING = 3'd2;
  localparam [2:0] SLOT_SENDING = 3'd4;
  localparam [3:0] PHASE_SOLVE = 4'd3;
  localparam [3:0] PHASE_DONE = 4'd9;

  function automatic [2:0] state_of(input slot, input [2:0] state_0, input [2:0] state_1);
    state_of = slot ? state_1 : state_0;
  endfunction

  // INFORMATION STREAM
  a_tready_reset :
  assert property (@(posedge clk) rst |-> !s_info_tready);

  a_tready_only_with_room :
  assert property (@(posedge clk) s_info_tready |-> (slot_state_0 == SLOT_FREE ||
                                                     slot_state_1 == SLOT_FREE));

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.

  // The source must hold a beat that was not taken.
  a_source_holds :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_info_tvalid && !s_info_tready |=> s_info_tvalid && $stable(
      s_info_tdata
  ) && $stable(
      s_info_tlast
  ) && $stable(
      s_info_tuser
  ));

  // LINE
  a_valid_reset :
  assert property (@(posedge clk) rst |-> !m_code_valid);

  reg [6:0] cycles_since_reset;
  reg       valid_seen;
  always @(posedge clk) begin
    if (rst) begin
      cycles_since_reset <= 7'd0;
      valid_seen         <= 1'b0;
    end else begin
      if (cycles_since_reset != 7'd127) cycles_since_reset <= cycles_since_reset + 7'd1;
      if (m_code_valid) valid_seen <= 1'b1;
    end
  end

  a_valid_rises :
  assert property (@(posedge clk) disable iff ($sampled(rst)) cycles_since_reset == 7'd64 |-> valid_seen);

  generate
    if (LIFT == 256) begin : g_gapless
      a_gapless :
      assert property (@(posedge clk) disable iff ($sampled(rst)) valid_seen |-> m_code_valid);
    end
  endgenerate

  // BUFFER OWNERSHIP
  // A slot is freed in the last line cycle of its frame, after the next frame
  // has taken the other slot, so both are SENDING for up to 3 cycles.
  wire      both_sending = slot_state_0 == SLOT_SENDING && slot_state_1 == SLOT_SENDING;
  reg [2:0] both_sending_cycles;
  always @(posedge clk) begin
    if (rst || !both_sending) both_sending_cycles <= 3'd0;
    else if (both_sending_cycles != 3'd7) both_sending_cycles <= both_sending_cycles + 3'd1;
  end

  a_sending_overlap :
  assert property (@(posedge clk) disable iff ($sampled(rst)) both_sending |-> both_sending_cycles < 3'd3);

  a_one_encoding :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      !(slot_state_0 == SLOT_ENCODING && slot_state_1 == SLOT_ENCODING));

  a_legal_state :
  assert property (@(posedge clk) disable iff ($sampled(rst)) slot_state_0 <= 3'd4 && slot_state_1 <= 3'd4);

  a_input_writes_free :
  assert property (@(posedge clk) disable iff ($sampled(rst)) input_wr_enable |-> state_of(input_wr_addr >= INFO_WORDS, slot_state_0, slot_state_1) == SLOT_FREE);

  a_engine_reads_own :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      engine_info_rd |-> (engine_info_addr >= INFO_WORDS) == engine_slot &&
      state_of(engine_slot, slot_state_0, slot_state_1) == SLOT_ENCODING);

  a_parity_writes_own :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      parity_wr_enable |-> (parity_wr_addr >= PARITY_COLS) == engine_slot &&
      state_of(engine_slot, slot_state_0, slot_state_1) == SLOT_ENCODING);

  a_line_reads_sending :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (line_info_rd || line_parity_rd) |-> !line_frame_fill &&
      state_of(line_frame_slot, slot_state_0, slot_state_1) == SLOT_SENDING);

  // The stores are not a power of two deep, so every address must stay in range.
  a_store_address_range :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (input_wr_enable |-> input_wr_addr < 2 * INFO_WORDS) and
      (engine_info_rd |-> engine_info_addr < 2 * INFO_WORDS) and
      (parity_wr_enable |-> parity_wr_addr < 2 * PARITY_COLS));

  a_line_reads_own :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (line_info_rd |-> line_info_addr < 2 * INFO_WORDS &&
          (line_info_addr >= INFO_WORDS) == line_frame_slot) and
      (line_parity_rd |-> line_parity_addr < 2 * PARITY_COLS &&
          (line_parity_addr >= PARITY_COLS) == line_frame_slot));

  a_shaped_data_only :
  assert property (@(posedge clk) disable iff ($sampled(rst)) line_frame_shaped |-> !line_frame_fill);

  // PARITY ENGINE
  // A job has a fixed length; its datapath must be finished when it ends.
  a_encode_in_time :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      engine_timer_end |-> engine_phase == PHASE_DONE);

  a_engine_slot_encoding :
  assert property (@(posedge clk) disable iff ($sampled(rst)) engine_active |-> state_of(engine_slot, slot_state_0, slot_state_1) == SLOT_ENCODING);

  a_row_has_edges :
  assert property (@(posedge clk) disable iff ($sampled(rst)) engine_core_issue |-> engine_row_pairs != 4'd0);

  // The back substitution assumes columns 25..27 form the dual diagonal with
  // shift 0 and that column 24 is one circulant or three with a cancelling pair.
  wire [5:0] dual_column = engine_edge_column;
  a_dual_diagonal :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      engine_core_issue && engine_edge_used && dual_column > 6'd24 && dual_column < 6'd28 |->
      engine_edge_shift == 8'd0 &&
      (engine_row[1:0] == dual_column[1:0] - 2'd1 || engine_row[1:0] == dual_column[1:0]));

  wire [2:0] pivot_count = engine_pivot_present[0] + engine_pivot_present[1] +
      engine_pivot_present[2] + engine_pivot_present[3];
  wire pivot_pair = (engine_pivot_present[0] && engine_pivot_present[1] &&
                     engine_pivot_shift_0 == engine_pivot_shift_1) ||
      (engine_pivot_present[0] && engine_pivot_present[2] && engine_pivot_shift_0 == engine_pivot_shift_2) ||
      (engine_pivot_present[0] && engine_pivot_present[3] && engine_pivot_shift_0 == engine_pivot_shift_3) ||
      (engine_pivot_present[1] && engine_pivot_present[2] && engine_pivot_shift_1 == engine_pivot_shift_2) ||
      (engine_pivot_present[1] && engine_pivot_present[3] && engine_pivot_shift_1 == engine_pivot_shift_3) ||
      (engine_pivot_present[2] && engine_pivot_present[3] && engine_pivot_shift_2 == engine_pivot_shift_3);

  a_pivot_column :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      engine_phase == PHASE_SOLVE |-> pivot_count == 3'd1 || (pivot_count == 3'd3 && pivot_pair));

  // RATE COUNTDOWN
  wire frame_started = ev_frame_sent || ev_fill_sent;
  reg [`NYK_RATE_W-1:0] last_current;
  reg [`NYK_RATE_W-1:0] last_next;
  reg [1:0] last_countdown;
  reg last_pending;

  always @(posedge clk) begin
    if (rst) begin
      last_current   <= `NYK_RATE_RESET;
      last_next      <= `NYK_RATE_RESET;
      last_countdown <= 2'd0;
      last_pending   <= 1'b0;
    end else if (frame_started) begin
      last_current   <= frame_current;
      last_next      <= frame_next;
      last_countdown <= frame_countdown;
      last_pending   <= frame_pending;
    end
  end

  // STORE READS OF A FRAME
  // In either line order a data frame reads every information word once and
  // the parity columns 24..27+e once. Its reads fall between its own start
  // event and the next one.
  int unsigned frame_info_reads;
  int unsigned frame_parity_reads;
  reg frame_seen;
  reg frame_was_fill;
  reg [`NYK_RATE_W-1:0] frame_was_rate;

  always @(posedge clk) begin
    if (rst) begin
      frame_seen         <= 1'b0;
      frame_info_reads   <= 0;
      frame_parity_reads <= 0;
    end else if (frame_started) begin
      frame_seen         <= 1'b1;
      frame_was_fill     <= line_frame_fill;
      frame_was_rate     <= frame_current;
      frame_info_reads   <= 0;
      frame_parity_reads <= 0;
    end else begin
      frame_info_reads   <= frame_info_reads + line_info_rd;
      frame_parity_reads <= frame_parity_reads + line_parity_rd;
    end
  end

  a_frame_reads :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_started && frame_seen |->
      frame_info_reads == (frame_was_fill ? 0 : INFO_WORDS) &&
      frame_parity_reads == (frame_was_fill ? 0 : 4 + int'(frame_was_rate)));

  a_event_one_kind :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !(ev_frame_sent && ev_fill_sent));

  a_countdown_steps :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_started && last_pending && last_countdown != 2'd0 |->
      frame_current == last_current && frame_next == last_next &&
      frame_countdown == last_countdown - 2'd1 && frame_pending);

  a_change_applies :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_started && last_pending && last_countdown == 2'd0 |-> frame_current == last_next);

  a_no_change_keeps :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_started && !last_pending |-> frame_current == last_current);

  a_announce_shape :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_started && frame_pending && !(last_pending && last_countdown != 2'd0) |->
      frame_countdown == `NYK_COUNTDOWN_START && frame_next != frame_current);

  a_idle_shape :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_started && !frame_pending |-> frame_next == frame_current && frame_countdown == 2'd0);

  a_rates_legal :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      frame_current <= `NYK_RATE_MAX && frame_next <= `NYK_RATE_MAX);

  // FRAME PERIOD
  // A frame starts F(e) cycles after the one before, e being the rate of the
  // earlier frame, and its beats leave three cycles after its start event.
  localparam LINE_DELAY = 3;
  localparam COLUMN_BEATS = LIFT / `NYK_LINE_W;
  int unsigned since_frame;
  int unsigned frame_period;
  int unsigned frame_beats;
  reg framed;

  always @(posedge clk) begin
    if (rst) begin
      framed      <= 1'b0;
      since_frame <= 0;
    end else if (frame_started) begin
      framed       <= 1'b1;
      since_frame  <= 1;
      frame_period <= `NYK_FRAME_BASE + `NYK_FRAME_STEP * int'(frame_current);
      frame_beats  <= `NYK_HDR_BEATS + (`NYK_CORE_COLS + int'(frame_current)) * COLUMN_BEATS;
    end else begin
      since_frame <= since_frame + 1;
    end
  end

  a_frame_period :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      framed |-> (frame_started == (since_frame == frame_period)) && since_frame <= frame_period);

  a_frame_beats :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      framed && since_frame >= LINE_DELAY && since_frame < frame_period |->
      m_code_valid == (since_frame < LINE_DELAY + frame_beats));

  a_first_frame :
  assert property (@(posedge clk) $fell(rst) |-> ##3 !m_code_valid ##1 m_code_valid);

  // COVER
  c_fill :
  cover property (@(posedge clk) ev_fill_sent);
  c_data :
  cover property (@(posedge clk) ev_frame_sent);
  c_framing_error :
  cover property (@(posedge clk) ev_framing_error);
  c_announce :
  cover property (@(posedge clk) frame_started && frame_countdown == 2'd3);
  c_change :
  cover property (@(posedge clk) frame_started && last_pending && last_countdown == 2'd0);
  c_backpressure :
  cover property (@(posedge clk) s_info_tvalid && !s_info_tready && !rst);
  c_start_mark :
  cover property (@(posedge clk) s_info_tvalid && s_info_tready && s_info_tuser);

endmodule

bind nyk_enc nyk_enc_checker #(
    .LIFT(LIFT)
) enc_checker (
    .clk                 (clk),
    .rst                 (rst),
    .s_info_tdata        (s_info_tdata),
    .s_info_tvalid       (s_info_tvalid),
    .s_info_tready       (s_info_tready),
    .s_info_tlast        (s_info_tlast),
    .s_info_tuser        (s_info_tuser),
    .m_code_valid        (m_code_valid),
    .ev_frame_sent       (ev_frame_sent),
    .ev_fill_sent        (ev_fill_sent),
    .ev_framing_error    (ev_framing_error),
    .slot_state_0        (slot_state_reg[0]),
    .slot_state_1        (slot_state_reg[1]),
    .input_wr_enable     (input_wr_enable),
    .input_wr_addr       (6'(input_wr_addr)),
    .engine_info_rd      (engine_info_rd_enable && !line_info_rd_enable),
    .engine_info_addr    (6'(engine_info_rd_addr)),
    .engine_slot         (parity_engine.job_slot_reg),
    .engine_active       (parity_engine.job_active_reg),
    .engine_timer_end    (parity_engine.timer_end),
    .engine_phase        (parity_engine.phase_reg),
    .engine_pivot_present(parity_engine.pivot_present_reg),
    .engine_pivot_shift_0(8'(parity_engine.pivot_shift_reg[0])),
    .engine_pivot_shift_1(8'(parity_engine.pivot_shift_reg[1])),
    .engine_pivot_shift_2(8'(parity_engine.pivot_shift_reg[2])),
    .engine_pivot_shift_3(8'(parity_engine.pivot_shift_reg[3])),
    .engine_core_issue   (parity_engine.core_phase && parity_engine.issue),
    .engine_edge_used    (parity_engine.edge_used),
    .engine_edge_column  (parity_engine.edge_column),
    .engine_edge_shift   (8'(parity_engine.edge_shift)),
    .engine_row          (parity_engine.row_reg),
    .engine_row_pairs    (parity_engine.table_row_pairs),
    .parity_wr_enable    (parity_wr_enable),
    .parity_wr_addr      (parity_wr_addr),
    .line_info_rd        (line_info_rd_enable),
    .line_parity_rd      (line_parity_rd_enable),
    .line_frame_slot     (line.frame_slot_reg),
    .line_frame_fill     (line.frame_fill_reg),
    .line_frame_shaped   (line.frame_shaped_reg),
    .line_info_addr      (6'(line_info_rd_addr)),
    .line_parity_addr    (5'(line_parity_rd_addr)),
    .frame_current       (line.frame_current_reg),
    .frame_next          (line.frame_next_reg),
    .frame_countdown     (line.frame_countdown_reg),
    .frame_pending       (line.frame_pending_reg)
);
