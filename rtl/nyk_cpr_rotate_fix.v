// Lookahead of the rotated symbols with the tracker's quadrant fix, marks and output register.
`include "nyk_defs.vh"

module nyk_cpr_rotate_fix (
    input  wire                       clk,
    input  wire                       rst,
    // Rotated symbols
    input  wire [`NYK_CPR_BEAT_W-1:0] rot_data,
    input  wire                       rot_valid,
    input  wire                       rot_enable,
    // Tracker decisions
    input  wire                       decision_valid,
    input  wire [`NYK_CPR_QUAD_W-1:0] fix_x,
    input  wire [`NYK_CPR_QUAD_W-1:0] fix_y,
    input  wire [ `NYK_CPR_AGE_W-1:0] header_age,
    input  wire                       header_slot,
    input  wire                       mark_header,
    input  wire                       mark_slip_x,
    input  wire                       mark_slip_y,
    input  wire                       acquired_set,
    input  wire                       acquired_clear,
    // Block output
    output wire [`NYK_CPR_BEAT_W-1:0] m_sym_data,
    output wire                       m_sym_valid,
    output wire [`NYK_CPR_USER_W-1:0] m_sym_user
);

  localparam SLOTS = `NYK_CPR_SLOTS;
  localparam SYM_W = `NYK_CPR_SYM_W;
  localparam SLOT_W = `NYK_CPR_SLOT_W;
  localparam BEAT_W = `NYK_CPR_BEAT_W;
  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam FIX_W = SLOTS * QUAD_W;  // quarter turns of each slot
  localparam USER_W = `NYK_CPR_USER_W;
  localparam AGE_W = `NYK_CPR_AGE_W;
  // Stages by the cycle after the beat was on the input
  localparam ROTATED = `NYK_CPR_STAGE_ROTATED;
  localparam FIRST_FIX = `NYK_CPR_STAGE_PHASE + 1;  // the first beat that read the old K
  localparam LAST_FIX = `NYK_CPR_STAGE_FIX;
  // A decision held in d - 1 is registered, and header_age counts from h + 32 to
  // d - 1, so in cycle d beat h is at stage header_age + HEADER_BASE.
  localparam HEADER_BASE = ROTATED + 1;
  localparam RING = LAST_FIX - HEADER_BASE;  // one less than the lookahead, for the read register
  localparam RING_W = BEAT_W + 1;  // enable and the beat

  // DECISION REGISTER
  reg take_reg[FIRST_FIX:LAST_FIX];  // the beat is from the header's first beat on
  reg header_reg[HEADER_BASE:LAST_FIX];  // the beat is the header's first beat
  reg [QUAD_W-1:0] fix_x_reg;
  reg [QUAD_W-1:0] fix_y_reg;
  reg header_slot_reg;
  reg mark_header_reg;
  reg mark_slip_x_reg;
  reg mark_slip_y_reg;
  reg acquired_set_reg;
  reg acquired_clear_reg;
  integer stage;

  genvar decision_stage;
  generate
    for (
        decision_stage = FIRST_FIX; decision_stage <= LAST_FIX; decision_stage = decision_stage + 1
    ) begin : g_decision
      localparam DISTANCE = (decision_stage > HEADER_BASE) ? decision_stage - HEADER_BASE : 0;
      localparam [AGE_W-1:0] AGE = DISTANCE[AGE_W-1:0];
      wire from_header;

      if (decision_stage > HEADER_BASE) begin : g_after
        assign from_header = (header_age >= AGE);
      end else begin : g_before
        assign from_header = 1'b1;
      end

      always @(posedge clk) begin
        if (rst) take_reg[decision_stage] <= 1'b0;
        else take_reg[decision_stage] <= decision_valid && from_header;
      end

      if (decision_stage >= HEADER_BASE) begin : g_first
        always @(posedge clk) begin
          if (rst) header_reg[decision_stage] <= 1'b0;
          else header_reg[decision_stage] <= decision_valid && (header_age == AGE);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    fix_x_reg       <= fix_x;
    fix_y_reg       <= fix_y;
    header_slot_reg <= header_slot;
    if (rst || !decision_valid) begin
      mark_header_reg    <= 1'b0;
      mark_slip_x_reg    <= 1'b0;
      mark_slip_y_reg    <= 1'b0;
      acquired_set_reg   <= 1'b0;
      acquired_clear_reg <= 1'b0;
    end else begin
      mark_header_reg    <= mark_header;
      mark_slip_x_reg    <= mark_slip_x;
      mark_slip_y_reg    <= mark_slip_y;
      acquired_set_reg   <= acquired_set;
      acquired_clear_reg <= acquired_clear;
    end
  end

  // ACQUIRED FOR THE BEATS STILL TO COME
  reg  acquired_reg;
  wire acquired_change = acquired_set_reg || acquired_clear_reg;
  wire acquired_next = acquired_set_reg || (acquired_reg && !acquired_clear_reg);

  always @(posedge clk) begin
    if (rst) acquired_reg <= 1'b0;
    else acquired_reg <= acquired_next;
  end

  // LOOKAHEAD
  reg valid_reg[HEADER_BASE:LAST_FIX];
  reg [USER_W-1:0] user_reg[HEADER_BASE:LAST_FIX];
  reg [FIX_W-1:0] fix_reg[FIRST_FIX+1:LAST_FIX];

  // Every stage shows its beat's fix and sideband with this cycle's decision
  // already applied. These values move on and reach the output.
  wire [FIX_W-1:0] fix_now[FIRST_FIX:LAST_FIX];
  wire [USER_W-1:0] user_now[HEADER_BASE:LAST_FIX];

  wire [USER_W-1:1] header_marks;
  assign header_marks[`NYK_CPR_USER_HEADER] = mark_header_reg;
  assign header_marks[`NYK_CPR_USER_HEADER_SLOT] = mark_header_reg && header_slot_reg;
  assign header_marks[`NYK_CPR_USER_SLIP_X] = mark_slip_x_reg;
  assign header_marks[`NYK_CPR_USER_SLIP_Y] = mark_slip_y_reg;

  genvar fix_stage;
  genvar slot;
  generate
    for (fix_stage = FIRST_FIX; fix_stage <= LAST_FIX; fix_stage = fix_stage + 1) begin : g_fix
      wire [FIX_W-1:0] stored;
      wire first_beat;

      if (fix_stage == FIRST_FIX) begin : g_entry
        assign stored = {FIX_W{1'b0}};
      end else begin : g_stored
        assign stored = fix_reg[fix_stage];
      end

      if (fix_stage < HEADER_BASE) begin : g_payload
        assign first_beat = 1'b0;
      end else begin : g_header
        assign first_beat = header_reg[fix_stage];
      end

      // In the first beat of a header in slot 2, slots 0 and 1 are before it.
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire taken = take_reg[fix_stage] && !(slot < 2 && first_beat && header_slot_reg);
        wire [QUAD_W-1:0] amount = (slot % 2 == 0) ? fix_x_reg : fix_y_reg;
        assign fix_now[fix_stage][slot*QUAD_W+:QUAD_W] =
            stored[slot*QUAD_W+:QUAD_W] + (taken ? amount : {QUAD_W{1'b0}});
      end

      if (fix_stage >= HEADER_BASE) begin : g_user
        assign user_now[fix_stage][USER_W-1:1] = user_reg[fix_stage][USER_W-1:1] |
            (first_beat ? header_marks[USER_W-1:1] : {(USER_W - 1) {1'b0}});
        assign user_now[fix_stage][`NYK_CPR_USER_ACQUIRED] =
            (acquired_change && take_reg[fix_stage]) ? acquired_set_reg :
            user_reg[fix_stage][`NYK_CPR_USER_ACQUIRED];
      end
    end
  endgenerate

  wire [USER_W-1:0] entry_user = {{(USER_W - 1) {1'b0}}, acquired_next};

  always @(posedge clk) begin
    user_reg[HEADER_BASE] <= entry_user;
    for (stage = HEADER_BASE + 1; stage <= LAST_FIX; stage = stage + 1) begin
      user_reg[stage] <= user_now[stage-1];
    end
    for (stage = FIRST_FIX + 1; stage <= LAST_FIX; stage = stage + 1) begin
      fix_reg[stage] <= fix_now[stage-1];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (stage = HEADER_BASE; stage <= LAST_FIX; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
    end else begin
      valid_reg[HEADER_BASE] <= rot_valid;
      for (stage = HEADER_BASE + 1; stage <= LAST_FIX; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
    end
  end

  // SYMBOL RING
  // The symbols wait in a ring written in place, as the oscillator output
  // does in the rotator, and only the leaving beat is read.
  reg [RING-1:0] ring_pointer_reg;  // one-hot
  reg [RING_W-1:0] ring_reg[0:RING-1];
  reg [RING_W-1:0] ring_word;
  reg [RING_W-1:0] leave_reg;
  integer entry;

  always @(*) begin
    ring_word = {RING_W{1'b0}};
    for (entry = 0; entry < RING; entry = entry + 1) begin
      ring_word = ring_word | ({RING_W{ring_pointer_reg[entry]}} & ring_reg[entry]);
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < RING; entry = entry + 1) begin
      if (ring_pointer_reg[entry]) ring_reg[entry] <= {rot_enable, rot_data};
    end
    leave_reg <= ring_word;
  end

  always @(posedge clk) begin
    if (rst) ring_pointer_reg <= {{(RING - 1) {1'b0}}, 1'b1};
    else ring_pointer_reg <= {ring_pointer_reg[RING-2:0], ring_pointer_reg[RING-1]};
  end

  // FIX AND OUTPUT REGISTER
  // A beat with ENABLE 0 takes no fix and no sideband. An invalid beat leaves as zero.
  wire fix_valid = valid_reg[LAST_FIX];
  wire fix_enable = leave_reg[BEAT_W];
  wire [BEAT_W-1:0] fix_data = leave_reg[BEAT_W-1:0];
  wire [FIX_W-1:0] fix_turns = fix_enable ? fix_now[LAST_FIX] : {FIX_W{1'b0}};
  wire [BEAT_W-1:0] fixed_data;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_turn
      wire [ SYM_W-1:0] symbol_i = fix_data[slot*SLOT_W+:SYM_W];
      wire [ SYM_W-1:0] symbol_q = fix_data[slot*SLOT_W+SYM_W+:SYM_W];
      reg  [SLOT_W-1:0] turned;

      always @(*) begin
        case (fix_turns[slot*QUAD_W+:QUAD_W])
          2'd0: turned = {symbol_q, symbol_i};
          2'd1: turned = {symbol_i, -symbol_q};
          2'd2: turned = {-symbol_q, -symbol_i};
          default: turned = {-symbol_i, symbol_q};
        endcase
      end

      assign fixed_data[slot*SLOT_W+:SLOT_W] = turned;
    end
  endgenerate

  reg [BEAT_W-1:0] output_data_reg;
  reg output_valid_reg;
  reg [USER_W-1:0] output_user_reg;

  always @(posedge clk) begin
    if (rst) output_valid_reg <= 1'b0;
    else output_valid_reg <= fix_valid;
    output_data_reg <= (fix_valid && !rst) ? fixed_data : {BEAT_W{1'b0}};
    output_user_reg <= (fix_valid && fix_enable && !rst) ? user_now[LAST_FIX] : {USER_W{1'b0}};
  end

  // The output shows an invalid beat while reset is high, as the codec's valids do.
  assign m_sym_valid = output_valid_reg && !rst;
  assign m_sym_data  = rst ? {BEAT_W{1'b0}} : output_data_reg;
  assign m_sym_user  = rst ? {USER_W{1'b0}} : output_user_reg;

endmodule
