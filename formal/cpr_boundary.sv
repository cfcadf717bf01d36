// Quadrant fix of one watched beat against the tracker's decisions, at nyk_cpr_rotate.
`include "nyk_defs.vh"

module nyk_cpr_boundary_formal (
    input wire clk,
    input wire rst,
    input wire [`NYK_CPR_NCO_BEAT_W-1:0] nco_data,
    input wire nco_valid,
    input wire nco_enable,
    input wire [`NYK_CPR_PHASE_W-1:0] phase_x,
    input wire [`NYK_CPR_PHASE_W-1:0] phase_y,
    input wire [`NYK_CPR_QUAD_W-1:0] quadrant_x,
    input wire [`NYK_CPR_QUAD_W-1:0] quadrant_y,
    input wire decision_valid,
    input wire [`NYK_CPR_QUAD_W-1:0] fix_x,
    input wire [`NYK_CPR_QUAD_W-1:0] fix_y,
    input wire [`NYK_CPR_AGE_W-1:0] header_age,
    input wire header_slot,
    input wire mark_header,
    input wire mark_slip_x,
    input wire mark_slip_y,
    input wire acquired_set,
    input wire acquired_clear,
    input wire watch  // start watching the beat at the oscillator output
);

  localparam SLOTS = `NYK_CPR_SLOTS;
  localparam SYM_W = `NYK_CPR_SYM_W;
  localparam SLOT_W = `NYK_CPR_SLOT_W;
  localparam BEAT_W = `NYK_CPR_BEAT_W;
  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam AGE_W = `NYK_CPR_AGE_W;
  localparam NCO = `NYK_CPR_STAGE_NCO;
  localparam PHASE = `NYK_CPR_STAGE_PHASE;
  localparam ROTATED = `NYK_CPR_STAGE_ROTATED;
  localparam LATENCY = `NYK_CPR_LATENCY;
  // Cycles since the watched beat c was at the oscillator output (c + 6)
  localparam READ_K = PHASE - NCO;  // K and P read in c + 28
  localparam TURNED = ROTATED - 1 - NCO;  // coarse turn registered in c + 31
  localparam CAPTURE = ROTATED - NCO;  // rot_data in c + 32
  localparam LAST_DECISION = LATENCY - 2 - NCO;  // a pulse in c + 62 still reaches the beat
  localparam LEAVE = LATENCY - NCO;  // m_sym in c + 64
  localparam HEADER_AT_BEAT = ROTATED - NCO;  // h = c when header_age = age - 26

  wire [         BEAT_W-1:0] rot_data;
  wire                       rot_valid;
  wire [         BEAT_W-1:0] m_sym_data;
  wire                       m_sym_valid;
  wire [`NYK_CPR_USER_W-1:0] m_sym_user;

  nyk_cpr_rotate dut (
      .clk           (clk),
      .rst           (rst),
      .nco_data      (nco_data),
      .nco_valid     (nco_valid),
      .nco_enable    (nco_enable),
      .phase_x       (phase_x),
      .phase_y       (phase_y),
      .quadrant_x    (quadrant_x),
      .quadrant_y    (quadrant_y),
      .decision_valid(decision_valid),
      .fix_x         (fix_x),
      .fix_y         (fix_y),
      .header_age    (header_age),
      .header_slot   (header_slot),
      .mark_header   (mark_header),
      .mark_slip_x   (mark_slip_x),
      .mark_slip_y   (mark_slip_y),
      .acquired_set  (acquired_set),
      .acquired_clear(acquired_clear),
      .rot_data      (rot_data),
      .rot_valid     (rot_valid),
      .m_sym_data    (m_sym_data),
      .m_sym_valid   (m_sym_valid),
      .m_sym_user    (m_sym_user)
  );

  integer slot;

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // K FOLLOWS THE DECISIONS
  // As in nyk_cpr_phase, a decision pulse held in d - 1 is added to K from
  // cycle d, and reset clears K.
  reg [QUAD_W-1:0] k_x;
  reg [QUAD_W-1:0] k_y;

  always @(posedge clk) begin
    if (rst) begin
      k_x <= {QUAD_W{1'b0}};
      k_y <= {QUAD_W{1'b0}};
    end else if (decision_valid) begin
      k_x <= k_x + fix_x;
      k_y <= k_y + fix_y;
    end
  end

  always @(*) begin
    if (started) assume (quadrant_x == k_x && quadrant_y == k_y);
  end

  // WATCHED BEAT
  // One beat is picked at the oscillator output and followed to the output.
  // A reset drops it.
  reg watching = 1'b0;
  reg [6:0] age;
  reg watch_valid;
  reg watch_enable;
  reg [QUAD_W-1:0] turn_x;
  reg [QUAD_W-1:0] turn_y;
  reg [BEAT_W-1:0] rotated;
  reg [QUAD_W-1:0] fix_expect[0:SLOTS-1];

  wire [5:0] angle_x = phase_x[5:0] + {quadrant_x, 4'd0} - 6'd8;
  wire [5:0] angle_y = phase_y[5:0] + {quadrant_y, 4'd0} - 6'd8;

  // A decision pulse reaches the watched beat when the beat read the old K
  // (the pulse is in c + 28 or later), has not left (c + 62 or earlier) and
  // is at or after the header's first beat h = (d - 1) - 32 - header_age.
  wire reaches = watching && decision_valid && age >= READ_K && age <= LAST_DECISION &&
      {1'b0, header_age} + HEADER_AT_BEAT >= age;
  wire at_header = {1'b0, header_age} + HEADER_AT_BEAT == age;

  always @(posedge clk) begin
    if (rst) begin
      watching <= 1'b0;
    end else if (!watching) begin
      if (watch) begin
        watching     <= 1'b1;
        age          <= 7'd1;
        watch_valid  <= nco_valid;
        watch_enable <= nco_enable;
        for (slot = 0; slot < SLOTS; slot = slot + 1) fix_expect[slot] <= {QUAD_W{1'b0}};
      end
    end else begin
      age <= age + 7'd1;
      if (age == LEAVE) watching <= 1'b0;
      if (age == READ_K) begin
        turn_x <= watch_enable ? angle_x[5:4] : 2'd0;
        turn_y <= watch_enable ? angle_y[5:4] : 2'd0;
      end
      if (age == CAPTURE) rotated <= rot_data;
      if (reaches) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (!(at_header && header_slot && slot < 2))
            fix_expect[slot] <= fix_expect[slot] + ((slot % 2 == 0) ? fix_x : fix_y);
        end
      end
    end
  end

  // j^turns of one symbol
  function [SLOT_W-1:0] quarter_turns;
    input [SLOT_W-1:0] symbol;
    input [QUAD_W-1:0] turns;
    reg [SYM_W-1:0] in_phase;
    reg [SYM_W-1:0] quadrature;
    begin
      in_phase   = symbol[SYM_W-1:0];
      quadrature = symbol[SLOT_W-1:SYM_W];
      case (turns)
        2'd0: quarter_turns = {quadrature, in_phase};
        2'd1: quarter_turns = {in_phase, -quadrature};
        2'd2: quarter_turns = {-quadrature, -in_phase};
        default: quarter_turns = {-in_phase, quadrature};
      endcase
    end
  endfunction

  reg [BEAT_W-1:0] expect_data;
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1)
    expect_data[slot*SLOT_W+:SLOT_W] = quarter_turns(
        rotated[slot*SLOT_W+:SLOT_W], watch_enable ? fix_expect[slot] : {QUAD_W{1'b0}});
  end

  // K READ BY THE BEAT
  always @(*) begin
    if (watching && age == TURNED && !rst) begin
      assert (dut.sum_turn_x_reg == turn_x);
      assert (dut.sum_turn_y_reg == turn_y);
    end
  end

  // FIX OF THE BEAT
  always @(*) begin
    if (watching && age == LEAVE && !rst) begin
      assert (m_sym_valid == watch_valid);
      if (watch_valid) assert (m_sym_data == expect_data);
    end
  end

  // INDUCTION STRENGTHENING
  // The watched beat is at stage age + 6 of the unit, so each stage's
  // registers hold its valid, enable, coarse turn, data and fix so far. In
  // the two rings the beat's enable and data stay in the entry that was
  // written when it arrived, and the pointers move on by one entry a cycle.
  localparam FIRST_DELAY = NCO + 1;
  localparam FIRST_FIX = PHASE + 1;
  localparam HEADER_BASE = ROTATED + 1;
  localparam LAST_FIX = `NYK_CPR_STAGE_FIX;
  localparam DELAY_RING = PHASE - NCO - 1;
  localparam LOOKAHEAD_RING = LAST_FIX - HEADER_BASE;
  localparam NCO_BEAT_W = `NYK_CPR_NCO_BEAT_W;

  reg [DELAY_RING-1:0] delay_entry;
  reg [LOOKAHEAD_RING-1:0] lookahead_entry;

  always @(posedge clk) begin
    if (!watching && watch) delay_entry <= dut.delay_pointer_reg;
    if (watching && age == CAPTURE) lookahead_entry <= dut.lookahead.ring_pointer_reg;
  end

  // A pointer turned on by up to one full turn
  wire [2*DELAY_RING-1:0] delay_turned = {delay_entry, delay_entry} << age;
  wire [2*LOOKAHEAD_RING-1:0] lookahead_turned = {lookahead_entry, lookahead_entry} << (age - CAPTURE);
  wire [DELAY_RING-1:0] delay_pointer = delay_turned[2*DELAY_RING-1:DELAY_RING];
  wire [LOOKAHEAD_RING-1:0] lookahead_pointer = lookahead_turned[2*LOOKAHEAD_RING-1:LOOKAHEAD_RING];

  function one_hot;
    input [63:0] bits;
    input integer width;
    integer bit_index;
    integer count;
    begin
      count = 0;
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (bit_index < width && bits[bit_index]) count = count + 1;
      end
      one_hot = (count == 1);
    end
  endfunction

  always @(*) begin
    if (started) begin
      assert (one_hot({{(64 - DELAY_RING) {1'b0}}, dut.delay_pointer_reg}, DELAY_RING));
      assert (one_hot({{(64 - LOOKAHEAD_RING) {1'b0}}, dut.lookahead.ring_pointer_reg},
                      LOOKAHEAD_RING));
    end
  end

  integer entry;

  always @(*) begin
    if (watching && !rst && age <= DELAY_RING) begin
      assert (dut.delay_pointer_reg == delay_pointer);
      for (entry = 0; entry < DELAY_RING; entry = entry + 1) begin
        if (delay_entry[entry]) begin
          assert (dut.delay_ring_reg[entry][NCO_BEAT_W] == watch_enable);
        end
      end
    end
    if (watching && !rst && age == READ_K) begin
      assert (dut.delay_reg[NCO_BEAT_W] == watch_enable);
    end
    if (watching && !rst && age > CAPTURE && age <= CAPTURE + LOOKAHEAD_RING) begin
      assert (dut.lookahead.ring_pointer_reg == lookahead_pointer);
      for (entry = 0; entry < LOOKAHEAD_RING; entry = entry + 1) begin
        if (lookahead_entry[entry]) begin
          assert (dut.lookahead.ring_reg[entry] == {watch_enable, rotated});
        end
      end
    end
    if (watching && !rst && age == LAST_FIX - NCO) begin
      assert (dut.lookahead.leave_reg == {watch_enable, rotated});
    end
  end

  genvar stage;
  generate
    for (stage = FIRST_DELAY; stage <= PHASE; stage = stage + 1) begin : g_delay
      always @(*) begin
        if (watching && age == stage - NCO && !rst) begin
          assert (dut.delay_valid_reg[stage] == watch_valid);
        end
      end
    end

    for (stage = HEADER_BASE; stage <= LAST_FIX; stage = stage + 1) begin : g_lookahead
      always @(*) begin
        if (watching && age == stage - NCO && !rst) begin
          assert (dut.lookahead.valid_reg[stage] == watch_valid);
        end
      end
    end

    for (stage = FIRST_FIX; stage <= LAST_FIX; stage = stage + 1) begin : g_fix
      always @(*) begin
        if (watching && age == stage - NCO && !rst)
          assert (dut.lookahead.fix_now[stage] ==
                  {fix_expect[3], fix_expect[2], fix_expect[1], fix_expect[0]});
      end
    end
  endgenerate

  always @(*) begin
    if (watching && !rst) begin
      assert (age >= 7'd1 && age <= LEAVE);
      if (age == READ_K + 1) begin
        assert (dut.lookup_valid_reg == watch_valid && dut.lookup_enable_reg == watch_enable);
        assert (dut.lookup_turn_x_reg == turn_x && dut.lookup_turn_y_reg == turn_y);
      end
      if (age == READ_K + 2) begin
        assert (dut.partial_valid_reg == watch_valid && dut.partial_enable_reg == watch_enable);
        assert (dut.partial_turn_x_reg == turn_x && dut.partial_turn_y_reg == turn_y);
      end
      if (age == TURNED) begin
        assert (dut.sum_valid_reg == watch_valid && dut.sum_enable_reg == watch_enable);
      end
      if (age == CAPTURE) begin
        assert (dut.rotated_valid_reg == watch_valid && dut.rotated_enable_reg == watch_enable);
      end
      if (age == LEAVE) begin
        assert (dut.lookahead.output_valid_reg == watch_valid);
      end
      if (age <= READ_K) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) assert (fix_expect[slot] == 2'd0);
      end
    end
  end

endmodule
