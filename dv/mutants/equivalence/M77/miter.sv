// Original and mutated receive output unit side by side, each behind the same receive deframer.
`include "nyk_defs.vh"

module nyk_dm_out_miter #(
    parameter LIFT = 32
) (
    input wire                        clk,
    input wire                        rst,
    // Codec information stream and settings, as at the top
    input wire [     `NYK_INFO_W-1:0] s_info_tdata,
    input wire                        s_info_tvalid,
    input wire                        s_info_tlast,
    input wire [    `NYK_TUSER_W-1:0] s_info_tuser,
    input wire                        rx_enable,
    input wire [`NYK_DM_WEIGHT_W-1:0] rx_weight,
    input wire [ `NYK_DM_GUARD_W-1:0] rx_guard,
    // Dematcher results, left free
    input wire                        result_valid,
    input wire [          LIFT/2-1:0] result_data,
    input wire                        result_weight_error
);

  localparam INFO_W = `NYK_INFO_W;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam BLOCK_W = `NYK_DM_BLOCK_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam USER_W = `NYK_DM_USER_W;
  localparam BEAT_W = $clog2(3 * LIFT / 8);
  localparam AGE_W = 9;
  localparam COUNT_W = 7;
  localparam [AGE_W-1:0] START_BASE = `NYK_DM_RX_LATENCY - 4;
  // start_reg is START_BASE less a 7-bit beat count, never below this
  localparam [AGE_W-1:0] START_MIN = START_BASE - ((1 << COUNT_W) - 1);
  localparam OUTPUTS_W = 9 + BEAT_W + INFO_W + USER_W + BLOCK_W;

  // DEFRAMER
  // One deframer feeds both copies and takes the original's requests. The
  // miter proves that the mutant makes the same requests, so this stands for
  // each copy with a deframer of its own.
  wire                store_valid;
  wire                store_buffer;
  wire [WEIGHT_W-1:0] store_weight;
  wire                abort_valid;
  wire                abort_buffer;
  wire [ BLOCK_W-1:0] abort_blocks;
  wire                frame_valid;
  wire [WEIGHT_W-1:0] frame_weight;
  wire                frame_change;
  wire                frame_uncorrectable;
  wire [  RATE_W-1:0] frame_rate;
  wire                frame_buffer;
  wire [  INFO_W-1:0] raw_read_data;
  wire [OUTPUTS_W-1:0] gold_outputs;
  wire [OUTPUTS_W-1:0] gate_outputs;

  // gold_outputs: raw_read_enable, raw_read_buffer, raw_read_addr,
  // buffer_free, buffer_index, then the client stream and the counters
  wire                gold_raw_read_enable = gold_outputs[0];
  wire                gold_raw_read_buffer = gold_outputs[1];
  wire [  BEAT_W-1:0] gold_raw_read_addr = gold_outputs[2+:BEAT_W];
  wire                gold_buffer_free = gold_outputs[2+BEAT_W];
  wire                gold_buffer_index = gold_outputs[3+BEAT_W];

  /* verilator lint_off PINCONNECTEMPTY */
  nyk_dm_deframe #(
      .LIFT(LIFT)
  ) u_deframe (
      .clk                (clk),
      .rst                (rst),
      .s_info_tdata       (s_info_tdata),
      .s_info_tvalid      (s_info_tvalid),
      .s_info_tlast       (s_info_tlast),
      .s_info_tuser       (s_info_tuser),
      .rx_enable          (rx_enable),
      .rx_weight          (rx_weight),
      .rx_guard           (rx_guard),
      .block_valid        (),
      .block_data         (),
      .block_weight       (),
      .store_valid        (store_valid),
      .store_buffer       (store_buffer),
      .store_weight       (store_weight),
      .abort_valid        (abort_valid),
      .abort_buffer       (abort_buffer),
      .abort_blocks       (abort_blocks),
      .frame_valid        (frame_valid),
      .frame_weight       (frame_weight),
      .frame_change       (frame_change),
      .frame_uncorrectable(frame_uncorrectable),
      .frame_rate         (frame_rate),
      .frame_buffer       (frame_buffer),
      .raw_read_enable    (gold_raw_read_enable),
      .raw_read_buffer    (gold_raw_read_buffer),
      .raw_read_addr      (gold_raw_read_addr),
      .raw_read_data      (raw_read_data),
      .buffer_free        (gold_buffer_free),
      .buffer_index       (gold_buffer_index),
      .rx_framing_error   (),
      .rx_frame_begin     (),
      .rx_begin_weight    (),
      .rx_busy            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  `define NYK_DM_OUT_PORTS(outputs) \
      .clk                    (clk), \
      .rst                    (rst), \
      .store_valid            (store_valid), \
      .store_buffer           (store_buffer), \
      .store_weight           (store_weight), \
      .abort_valid            (abort_valid), \
      .abort_buffer           (abort_buffer), \
      .abort_blocks           (abort_blocks), \
      .frame_valid            (frame_valid), \
      .frame_weight           (frame_weight), \
      .frame_change           (frame_change), \
      .frame_uncorrectable    (frame_uncorrectable), \
      .frame_rate             (frame_rate), \
      .frame_buffer           (frame_buffer), \
      .raw_read_enable        (outputs[0]), \
      .raw_read_buffer        (outputs[1]), \
      .raw_read_addr          (outputs[2+:BEAT_W]), \
      .raw_read_data          (raw_read_data), \
      .buffer_free            (outputs[2+BEAT_W]), \
      .buffer_index           (outputs[3+BEAT_W]), \
      .result_valid           (result_valid), \
      .result_data            (result_data), \
      .result_weight_error    (result_weight_error), \
      .m_data_tdata           (outputs[4+BEAT_W+:INFO_W]), \
      .m_data_tvalid          (outputs[4+BEAT_W+INFO_W]), \
      .m_data_tlast           (outputs[5+BEAT_W+INFO_W]), \
      .m_data_tuser           (outputs[6+BEAT_W+INFO_W+:USER_W]), \
      .rx_packet_done         (outputs[6+BEAT_W+INFO_W+USER_W]), \
      .rx_packet_shaped       (outputs[7+BEAT_W+INFO_W+USER_W]), \
      .rx_packet_bad          (outputs[8+BEAT_W+INFO_W+USER_W]), \
      .rx_packet_weight_errors(outputs[9+BEAT_W+INFO_W+USER_W+:BLOCK_W])

  nyk_dm_out #(
      .LIFT(LIFT)
  ) gold (
      `NYK_DM_OUT_PORTS(gold_outputs)
  );
  nyk_dm_out_mutant #(
      .LIFT(LIFT)
  ) gate (
      `NYK_DM_OUT_PORTS(gate_outputs)
  );

  // SAME START, RESET FIRST
  // Many registers of the output unit have no reset. Any start state of the
  // mutant is also one the original can take, so both start from the same
  // values, and the first cycle is a reset.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Every register of the output unit and its packer but shaped_reg and the
  // packet shape that is computed from it
  wire pack_agrees =
      gold.u_pack.fill_reg == gate.u_pack.fill_reg &&
      gold.u_pack.base_reg == gate.u_pack.base_reg &&
      gold.u_pack.valid_reg == gate.u_pack.valid_reg &&
      gold.u_pack.span_reg[0] == gate.u_pack.span_reg[0] &&
      gold.u_pack.span_reg[1] == gate.u_pack.span_reg[1] &&
      gold.u_pack.span_reg[2] == gate.u_pack.span_reg[2] &&
      gold.u_pack.amount_reg[0] == gate.u_pack.amount_reg[0] &&
      gold.u_pack.amount_reg[1] == gate.u_pack.amount_reg[1] &&
      gold.u_pack.amount_reg[2] == gate.u_pack.amount_reg[2] &&
      gold.u_pack.full_reg[0] == gate.u_pack.full_reg[0] &&
      gold.u_pack.full_reg[1] == gate.u_pack.full_reg[1] &&
      gold.u_pack.full_reg[2] == gate.u_pack.full_reg[2] &&
      gold.u_pack.base_line_reg[0] == gate.u_pack.base_line_reg[0] &&
      gold.u_pack.base_line_reg[1] == gate.u_pack.base_line_reg[1] &&
      gold.u_pack.base_line_reg[2] == gate.u_pack.base_line_reg[2] &&
      gold.u_pack.slot_reg == gate.u_pack.slot_reg &&
      gold.u_pack.last_reg == gate.u_pack.last_reg &&
      gold.u_pack.clear_reg == gate.u_pack.clear_reg &&
      gold.u_pack.acc_reg == gate.u_pack.acc_reg &&
      gold.u_pack.even_enable_reg == gate.u_pack.even_enable_reg &&
      gold.u_pack.even_addr_reg == gate.u_pack.even_addr_reg &&
      gold.u_pack.even_data_reg == gate.u_pack.even_data_reg &&
      gold.u_pack.odd_enable_reg == gate.u_pack.odd_enable_reg &&
      gold.u_pack.odd_addr_reg == gate.u_pack.odd_addr_reg &&
      gold.u_pack.odd_data_reg == gate.u_pack.odd_data_reg;

  wire slots_agree =
      gold.size_reg[0] == gate.size_reg[0] && gold.size_reg[1] == gate.size_reg[1] &&
      gold.errors_reg[0] == gate.errors_reg[0] && gold.errors_reg[1] == gate.errors_reg[1] &&
      gold.waiting_reg == gate.waiting_reg &&
      gold.age_reg[0] == gate.age_reg[0] && gold.age_reg[1] == gate.age_reg[1] &&
      gold.change_reg == gate.change_reg && gold.uncorrectable_reg == gate.uncorrectable_reg &&
      gold.rate_reg[0] == gate.rate_reg[0] && gold.rate_reg[1] == gate.rate_reg[1] &&
      gold.tail_reg[0] == gate.tail_reg[0] && gold.tail_reg[1] == gate.tail_reg[1] &&
      gold.product_reg[0] == gate.product_reg[0] && gold.product_reg[1] == gate.product_reg[1];

  wire groups_agree =
      gold.group_head_reg == gate.group_head_reg &&
      gold.group_count_reg == gate.group_count_reg &&
      gold.group_slot_reg == gate.group_slot_reg &&
      gold.group_open_reg == gate.group_open_reg &&
      gold.group_aborted_reg == gate.group_aborted_reg &&
      gold.group_size_reg[0] == gate.group_size_reg[0] &&
      gold.group_size_reg[1] == gate.group_size_reg[1] &&
      gold.group_size_reg[2] == gate.group_size_reg[2] &&
      gold.group_size_reg[3] == gate.group_size_reg[3] &&
      gold.group_expected_reg[0] == gate.group_expected_reg[0] &&
      gold.group_expected_reg[1] == gate.group_expected_reg[1] &&
      gold.group_expected_reg[2] == gate.group_expected_reg[2] &&
      gold.group_expected_reg[3] == gate.group_expected_reg[3] &&
      gold.consumed_reg == gate.consumed_reg;

  wire sequencer_agrees =
      gold.send_active_reg == gate.send_active_reg && gold.send_slot_reg == gate.send_slot_reg &&
      gold.item_reg == gate.item_reg && gold.words_end_reg == gate.words_end_reg &&
      gold.raw_stop_reg == gate.raw_stop_reg && gold.last_item_reg == gate.last_item_reg &&
      gold.raw_addr_reg == gate.raw_addr_reg &&
      gold.line_valid_reg == gate.line_valid_reg && gold.line_word_reg == gate.line_word_reg &&
      gold.line_raw_reg == gate.line_raw_reg && gold.line_first_reg == gate.line_first_reg &&
      gold.line_last_reg == gate.line_last_reg && gold.line_slot_reg == gate.line_slot_reg &&
      gold.line_odd_reg == gate.line_odd_reg && gold.coarse_reg == gate.coarse_reg &&
      gold.fine_reg == gate.fine_reg && gold.carry_reg == gate.carry_reg &&
      gold.fine_shift_reg == gate.fine_shift_reg;

  wire port_registers_agree =
      gold.tdata_reg == gate.tdata_reg && gold.tvalid_reg == gate.tvalid_reg &&
      gold.tlast_reg == gate.tlast_reg && gold.tuser_reg == gate.tuser_reg &&
      gold.done_reg == gate.done_reg && gold.shaped_out_reg == gate.shaped_out_reg &&
      gold.bad_out_reg == gate.bad_out_reg && gold.errors_out_reg == gate.errors_out_reg &&
      gold.free_reg == gate.free_reg && gold.free_index_reg == gate.free_index_reg;

  wire state_agrees = pack_agrees && slots_agree && groups_agree && sequencer_agrees &&
      port_registers_agree;

  wire [1:0] shaped_agrees;
  wire [1:0] raw_end_agrees;
  wire [1:0] beats_agree;
  wire [1:0] start_agrees;
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_agree
      assign shaped_agrees[b] = gold.shaped_reg[b] == gate.shaped_reg[b];
      assign raw_end_agrees[b] = gold.raw_end_reg[b] == gate.raw_end_reg[b];
      assign beats_agree[b] = gold.beats_reg[b] == gate.beats_reg[b];
      assign start_agrees[b] = gold.start_reg[b] == gate.start_reg[b];
    end
  endgenerate

  always @(*) begin
    if (!started) begin
      assume (rst);
      assume (state_agrees);
      assume (shaped_agrees == 2'b11);
      assume (raw_end_agrees == 2'b11);
      assume (beats_agree == 2'b11);
      assume (start_agrees == 2'b11);
    end
  end

  // WORD STORE REQUESTS
  // Both copies' word stores read the same free word (see the script), which
  // stands for their contents while both take the same writes and reads.
  wire word_requests_agree =
      gold.even_write_enable == gate.even_write_enable &&
      gold.odd_write_enable == gate.odd_write_enable &&
      gold.even_write_addr == gate.even_write_addr &&
      gold.odd_write_addr == gate.odd_write_addr &&
      gold.even_write_data == gate.even_write_data &&
      gold.odd_write_data == gate.odd_write_data &&
      gold.even_read_enable == gate.even_read_enable &&
      gold.odd_read_enable == gate.odd_read_enable &&
      gold.word_read_addr == gate.word_read_addr;

  // SLOT USE
  // A slot is in use from its frame's frame_valid until the deframer sees
  // the buffer_free of its packet: while its packet waits, while the
  // sequencer sends it, while its items are in the gearbox, and in the
  // cycle of buffer_free. Every read of shaped_reg, and of the packet shape
  // computed from it, is of a slot in use.
  wire [1:0] held = u_deframe.held_reg;
  wire [1:0] pending = u_deframe.pending_reg;
  wire in_frame_stored = u_deframe.in_frame_reg & u_deframe.stored_reg;

  wire [1:0] waiting;
  wire [1:0] sending;
  wire [1:0] line_0;
  wire [1:0] line_1;
  wire [1:0] line_2;
  wire [1:0] freeing;
  wire [1:0] in_use;
  wire [1:0] frame_ends;
  wire [1:0] frame_stores;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_use
      assign waiting[b] = gold.waiting_reg[b];
      assign sending[b] = gold.send_active_reg & (gold.send_slot_reg == b);
      assign line_0[b] = gold.line_valid_reg[0] & (gold.line_slot_reg[0] == b);
      assign line_1[b] = gold.line_valid_reg[1] & (gold.line_slot_reg[1] == b);
      assign line_2[b] = gold.line_valid_reg[2] & (gold.line_slot_reg[2] == b);
      assign freeing[b] = gold.free_reg & (gold.free_index_reg == b);
      assign in_use[b] = waiting[b] | sending[b] | line_0[b] | line_1[b] | line_2[b] | freeing[b];
      assign frame_ends[b] = u_deframe.frame_valid_reg & (u_deframe.frame_buffer_reg == b);
      assign frame_stores[b] = u_deframe.store_valid_reg & (u_deframe.store_buffer_reg == b);
    end
  endgenerate

  // OUTPUTS, STATE AND STORE REQUESTS AGREE
  always @(*) begin
    if (started) begin
      assert (gold_outputs == gate_outputs);
      assert (state_agrees);
      assert (word_requests_agree);
    end
  end

  // INVARIANTS
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_invariants
      always @(*) begin
        if (started) begin
          // Deframer buffers: a pending buffer is held; the buffer of a
          // frame being stored is held and not pending; a frame's store and
          // its end find the buffer not pending and pending.
          if (pending[b]) assert (held[b]);
          if (in_frame_stored && u_deframe.buffer_reg == b) assert (held[b] && !pending[b]);
          if (frame_stores[b]) assert (!pending[b]);
          if (frame_ends[b]) assert (pending[b]);

          // A slot in use belongs to a pending buffer, and a frame that ends
          // finds its slot unused.
          if (in_use[b]) assert (pending[b]);
          if (frame_ends[b]) assert (!in_use[b]);

          // Nothing of a packet follows its last item, and a packet that is
          // sent no longer waits.
          if (sending[b]) assert (!waiting[b]);
          if (line_0[b] && gold.line_last_reg[0]) assert (!waiting[b] && !sending[b]);
          if (line_1[b] && gold.line_last_reg[1]) assert (!waiting[b] && !sending[b] && !line_0[b]);
          if (line_2[b] && gold.line_last_reg[2]) begin
            assert (!waiting[b] && !sending[b] && !line_0[b] && !line_1[b]);
          end
          if (freeing[b]) begin
            assert (!waiting[b] && !sending[b] && !line_0[b] && !line_1[b] && !line_2[b]);
          end

          // The mutant's shaped flag differs only in a slot not in use. The
          // packet shape follows shaped_reg one, two and three cycles later,
          // and a waiting packet is older than that before it can start.
          if (in_use[b]) assert (shaped_agrees[b]);
          if (waiting[b]) begin
            assert (gold.age_reg[b] >= 2);
            if (gold.age_reg[b] >= 3) assert (raw_end_agrees[b]);
            if (gold.age_reg[b] >= 4) assert (beats_agree[b]);
            if (gold.age_reg[b] >= 5) assert (start_agrees[b]);
          end
          assert (gold.start_reg[b] >= START_MIN && gate.start_reg[b] >= START_MIN);
        end
      end
    end
  endgenerate

  // frame_valid comes in the cycle after a frame's last beat, when no frame
  // is being stored.
  always @(*) begin
    if (started && u_deframe.frame_valid_reg) assert (!u_deframe.in_frame_reg);
  end

`ifdef SHAPED_DIFFERENCE
  // The mutant's shaped flag does differ behind the deframer (M77_differs.sby)
  always @(*) begin
    if (started) cover (shaped_agrees != 2'b11);
  end
`endif

endmodule
