// Original and mutated transmit frame buffers side by side, from one start state, on the same inputs.
`include "nyk_defs.vh"

module nyk_dm_frame_miter #(
    parameter LIFT = `NYK_LIFT
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        begin_valid,
    input wire [`NYK_DM_WEIGHT_W-1:0] begin_weight,
    input wire                        raw_valid,
    input wire [     `NYK_INFO_W-1:0] raw_data,
    input wire                        match_valid,
    input wire [          LIFT/2-1:0] match_data,
    input wire                        m_info_tready
);

  localparam N = LIFT / 2;
  localparam BEAT_W = `NYK_INFO_W;
  localparam FRAME_BEATS = 24 * LIFT / BEAT_W;
  localparam BEAT_INDEX_W = $clog2(FRAME_BEATS);
  localparam ROW_W = (N > BEAT_W) ? N : BEAT_W;
  localparam BLOCKS_PER_ROW = ROW_W / N;
  localparam BEATS_PER_ROW = ROW_W / BEAT_W;
  localparam OUTPUTS_W = 1 + BEAT_W + 5;

  wire [OUTPUTS_W-1:0] gold_outputs;
  wire [OUTPUTS_W-1:0] gate_outputs;

  `define NYK_DM_FRAME_PORTS(outputs) \
      .clk            (clk), \
      .rst            (rst), \
      .frame_grant    (outputs[0]), \
      .begin_valid    (begin_valid), \
      .begin_weight   (begin_weight), \
      .raw_valid      (raw_valid), \
      .raw_data       (raw_data), \
      .match_valid    (match_valid), \
      .match_data     (match_data), \
      .m_info_tdata   (outputs[1+:BEAT_W]), \
      .m_info_tvalid  (outputs[BEAT_W+1]), \
      .m_info_tready  (m_info_tready), \
      .m_info_tlast   (outputs[BEAT_W+2]), \
      .m_info_tuser   (outputs[BEAT_W+3]), \
      .tx_frame_sent  (outputs[BEAT_W+4]), \
      .tx_frame_shaped(outputs[BEAT_W+5])

  nyk_dm_frame #(
      .LIFT(LIFT)
  ) gold (
      `NYK_DM_FRAME_PORTS(gold_outputs)
  );
  nyk_dm_frame_mutant #(
      .LIFT(LIFT)
  ) gate (
      `NYK_DM_FRAME_PORTS(gate_outputs)
  );

  // RESET FIRST, FROM ONE START
  // The read pipeline's data registers have no reset. Any start state of the
  // mutant is also one the original can take, so both start from the same
  // values and are then reset.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // ISSUED MARKS
  // Mutated, a mark lasts one cycle unless its buffer begins again. The
  // original keeps it until then. A differing mark is never read while its
  // buffer is busy and selected for reading, because the next frame is read
  // only after the frame that set the mark has left.
  wire [1:0] gold_issued = gold.issued_reg;
  wire [1:0] gate_issued = gate.issued_reg;
  wire [1:0] gold_busy = gold.busy_reg;
  wire read_buffer = gold.read_buffer_reg;
  wire begin_buffer = gold.begin_buffer_reg;

  function issued_hidden;
    input buffer;
    begin
      issued_hidden = 1'b1;
      if (gold_issued[buffer] && !gate_issued[buffer]) begin
        issued_hidden = !(gold_busy[buffer] && read_buffer == buffer);
      end
      if (gate_issued[buffer] && gold_issued[buffer]) begin
        issued_hidden = read_buffer != buffer && gold.read_beat_reg == {BEAT_INDEX_W{1'b0}};
      end
      if (gate_issued[buffer] && !gold_issued[buffer]) begin
        issued_hidden = read_buffer != buffer && begin_buffer != buffer;
      end
    end
  endfunction

  // READ PIPELINE OF THE ORIGINAL
  // Beats wait in the output, skid and return registers in that order, at
  // most two at a time. A frame's last beat has therefore left by the time
  // the next frame's second beat is read, long before its last.
  wire out_valid = gold.out_valid_reg;
  wire skid_valid = gold.skid_valid_reg;
  wire return_valid = gold.return_valid_reg;
  wire out_end = out_valid && gold.out_last_reg;
  wire skid_end = skid_valid && gold.skid_last_reg;
  wire return_end = return_valid && gold.return_last_reg;
  wire [1:0] held = {1'b0, out_valid} + {1'b0, skid_valid} + {1'b0, return_valid};
  wire [1:0] ends = {1'b0, out_end} + {1'b0, skid_end} + {1'b0, return_end};
  wire [1:0] after_end = out_end ? {1'b0, skid_valid} + {1'b0, return_valid} :
      skid_end ? {1'b0, return_valid} : 2'd0;

  // A frame read out to its last beat and not yet sent
  function read_out_held;
    input buffer;
    begin
      read_out_held = 1'b1;
      if (gold_busy[buffer] && gold_issued[buffer]) begin
        read_out_held = gold.oldest_buffer_reg == buffer && read_buffer != buffer && ends == 2'd1;
      end
    end
  endfunction

  always @(*) begin
    if (started) begin
      assert (held <= 2'd2);
      assert (!skid_valid || out_valid);
      assert (ends <= 2'd1);
      if (ends == 2'd1) assert ({{(BEAT_INDEX_W - 2) {1'b0}}, after_end} == gold.read_beat_reg);
      assert (gold.oldest_buffer_reg == (read_buffer ^ (ends == 2'd1)));
      assert (read_out_held(1'b0));
      assert (read_out_held(1'b1));
      assert (issued_hidden(1'b0));
      assert (issued_hidden(1'b1));
    end
  end

  // OUTPUTS AGREE
  always @(*) assert (gold_outputs == gate_outputs);

  // STATE AGREES
  wire state_agrees =
      gold.busy_reg == gate.busy_reg && gold.shaped_reg == gate.shaped_reg &&
      gold.raw_done_reg == gate.raw_done_reg && gold.blocks_done_reg == gate.blocks_done_reg &&
      gold.begin_buffer_reg == gate.begin_buffer_reg &&
      gold.oldest_buffer_reg == gate.oldest_buffer_reg &&
      gold.raw_buffer_reg == gate.raw_buffer_reg && gold.raw_index_reg == gate.raw_index_reg &&
      gold.match_buffer_reg == gate.match_buffer_reg &&
      gold.block_index_reg == gate.block_index_reg &&
      gold.read_buffer_reg == gate.read_buffer_reg && gold.read_beat_reg == gate.read_beat_reg &&
      gold.return_valid_reg == gate.return_valid_reg &&
      gold.return_block_reg == gate.return_block_reg &&
      gold.return_last_reg == gate.return_last_reg &&
      gold.return_first_reg == gate.return_first_reg &&
      gold.out_valid_reg == gate.out_valid_reg && gold.out_data_reg == gate.out_data_reg &&
      gold.out_last_reg == gate.out_last_reg && gold.out_first_reg == gate.out_first_reg &&
      gold.skid_valid_reg == gate.skid_valid_reg && gold.skid_data_reg == gate.skid_data_reg &&
      gold.skid_last_reg == gate.skid_last_reg && gold.skid_first_reg == gate.skid_first_reg;

  // The stores are replaced by ram_free.v. Both copies read the same free
  // data, which stands for equal contents as long as their write and read
  // requests agree.
  `define NYK_DM_STORE_AGREES(store) \
      gold.store.rd_enable == gate.store.rd_enable && gold.store.rd_addr == gate.store.rd_addr && \
      gold.store.wr_enable == gate.store.wr_enable && gold.store.wr_addr == gate.store.wr_addr && \
      gold.store.wr_data == gate.store.wr_data

  wire stores_agree = `NYK_DM_STORE_AGREES(u_block_store) && `NYK_DM_STORE_AGREES(u_raw_store);

  always @(*) begin
    assume (gold.u_block_store.free_data == gate.u_block_store.free_data);
    assume (gold.u_raw_store.free_data == gate.u_raw_store.free_data);
    if (!started) begin
      assume (state_agrees);
      assume (gold.issued_reg == gate.issued_reg);
    end else begin
      assert (state_agrees);
    end
    assert (stores_agree);
  end

  generate
    if (BLOCKS_PER_ROW > 1) begin : g_gather
      always @(*) begin
        if (!started) assume (gold.g_gather.gather_reg == gate.g_gather.gather_reg);
        else assert (gold.g_gather.gather_reg == gate.g_gather.gather_reg);
      end
    end
    if (BEATS_PER_ROW > 1) begin : g_upper
      always @(*) begin
        if (!started) assume (gold.g_upper.upper_reg == gate.g_upper.upper_reg);
        else assert (gold.g_upper.upper_reg == gate.g_upper.upper_reg);
      end
    end
  endgenerate

endmodule
