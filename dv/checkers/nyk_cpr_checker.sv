// Latency, output beats, correction boundary and tracker rules of the carrier-phase recovery.
`include "nyk_defs.vh"

module nyk_cpr_checker (
    input logic                       clk,
    input logic                       rst,
    input logic [`NYK_CPR_BEAT_W-1:0] s_sym_data,
    input logic                       s_sym_valid,
    input logic [`NYK_CPR_BEAT_W-1:0] m_sym_data,
    input logic                       m_sym_valid,
    input logic [`NYK_CPR_USER_W-1:0] m_sym_user,
    input logic [               11:0] s_axil_awaddr,
    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,

    // Nets between the units
    input logic                        nco_enable,
    input logic                        estimate_valid,
    input logic                        estimate_valid_y,
    input logic [ `NYK_CPR_BEAT_W-1:0] rot_data,
    input logic                        rot_valid,
    input logic [ `NYK_CPR_QUAD_W-1:0] quadrant_x,
    input logic [ `NYK_CPR_QUAD_W-1:0] quadrant_y,
    input logic                        decision_valid,
    input logic [ `NYK_CPR_QUAD_W-1:0] fix_x,
    input logic [ `NYK_CPR_QUAD_W-1:0] fix_y,
    input logic [  `NYK_CPR_AGE_W-1:0] header_age,
    input logic                        header_slot,
    input logic                        mark_header,
    input logic                        mark_slip_x,
    input logic                        mark_slip_y,
    input logic                        acquired_set,
    input logic                        acquired_clear,
    input logic                        hunt_enable,
    input logic                        correct_enable,
    input logic                        event_candidate,
    input logic                        event_acquired,
    input logic                        event_found,
    input logic                        event_missed,
    input logic                        event_slip_x,
    input logic                        event_slip_y,
    input logic                        event_lock_lost,
    input logic [`NYK_CPR_STATE_W-1:0] state
);

  localparam int LATENCY = `NYK_CPR_LATENCY;
  localparam int SLOTS = `NYK_CPR_SLOTS;
  localparam int SLOT_W = `NYK_CPR_SLOT_W;
  localparam int SYM_W = `NYK_CPR_SYM_W;
  localparam int ROTATED = `NYK_CPR_STAGE_ROTATED;
  localparam int PHASE = `NYK_CPR_STAGE_PHASE;
  localparam int NCO = `NYK_CPR_STAGE_NCO;
  localparam int AGE_MAX = (1 << `NYK_CPR_AGE_W) - 1;  // an older header
  localparam logic [SYM_W-1:0] SYM_MIN = 8'h80;  // -128, never after the rotation

  // History entry k holds the value of k + 1 cycles ago. A beat leaving now
  // was on rot_data ROT_BACK cycles ago, and the decisions whose K arrived
  // after its rotation but before its fix are entries 1 to DECISION_BACK.
  localparam int ROT_BACK = LATENCY - ROTATED - 1;
  localparam int ENABLE_BACK = LATENCY - NCO - 1;
  localparam int DECISION_BACK = LATENCY - PHASE - 1;
  localparam int HEADER_AGE_NOW = LATENCY - ROTATED - 1;  // age + k of a header in the leaving beat

  localparam int FRAME_BASE = 456;  // F(e) = 456 + 16e valid beats
  localparam int FRAME_STEP = 16;
  localparam int RATE_MAX = `NYK_RATE_MAX;
  localparam int MISSES_MAX = `NYK_CPR_MISS_LIMIT;

  // FIXED LATENCY
  logic [LATENCY-1:0] valid_line;

  always_ff @(posedge clk) begin
    if (rst) valid_line <= '0;
    else valid_line <= {valid_line[LATENCY-2:0], s_sym_valid};
  end

  a_valid_reset :
  assert property (@(posedge clk) rst |-> !m_sym_valid)
  else $error("m_sym_valid high in reset");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_sym_valid == valid_line[LATENCY-1])
  else $error("m_sym_valid is not s_sym_valid of %0d cycles before", LATENCY);

  a_invalid_zero :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !m_sym_valid |-> m_sym_data == '0 && m_sym_user == '0)
  else $error("invalid output beat with data or sideband");

  a_stage_valid :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) estimate_valid == valid_line[`NYK_CPR_STAGE_ESTIMATE-1] && rot_valid == valid_line[ROTATED-1])
  else $error("estimate or rotated valid not at its stage");

  a_search_valid :
  assert property (@(posedge clk) disable iff ($sampled(rst)) estimate_valid == estimate_valid_y)
  else $error("the two phase searches disagree on valid");

  // No slot leaves the rotation at -128, so every later quarter turn is exact
  logic rot_saturated;
  always_comb begin
    rot_saturated = 1'b1;
    for (int slot = 0; slot < 2 * SLOTS; slot++) begin
      if (rot_data[slot*SYM_W+:SYM_W] == SYM_MIN) rot_saturated = 1'b0;
    end
  end

  a_rot_saturated :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rot_valid |-> rot_saturated)
  else $error("rotated symbol at -128");

  // K CHANGES ONLY AT DECISIONS
  a_quadrant_x :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !$past(
      rst
  ) |-> quadrant_x == $past(
      quadrant_x
  ) + ($past(
      decision_valid
  ) ? $past(
      fix_x
  ) : 2'd0))
  else $error("K of X changed other than by a decision");

  a_quadrant_y :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !$past(
      rst
  ) |-> quadrant_y == $past(
      quadrant_y
  ) + ($past(
      decision_valid
  ) ? $past(
      fix_y
  ) : 2'd0))
  else $error("K of Y changed other than by a decision");

  // CORRECTION BOUNDARY
  // The expected output of the leaving beat is its rotated symbols turned by
  // the fixes of every decision about a header at or before it whose K came
  // too late for its rotation.
  logic [`NYK_CPR_BEAT_W-1:0] rot_history[ROT_BACK + 1];
  logic enable_history[ENABLE_BACK + 1];
  logic decided[DECISION_BACK + 1];
  logic [`NYK_CPR_AGE_W-1:0] decided_age[DECISION_BACK + 1];
  logic decided_slot[DECISION_BACK + 1];
  logic [`NYK_CPR_QUAD_W-1:0] decided_fix_x[DECISION_BACK + 1];
  logic [`NYK_CPR_QUAD_W-1:0] decided_fix_y[DECISION_BACK + 1];
  logic decided_header[DECISION_BACK + 1];
  logic decided_slip_x[DECISION_BACK + 1];
  logic decided_slip_y[DECISION_BACK + 1];
  logic decided_set[DECISION_BACK + 1];
  logic decided_clear[DECISION_BACK + 1];
  logic acquired_before;  // decisions older than the window

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k <= ROT_BACK; k++) rot_history[k] <= '0;
      for (int k = 0; k <= ENABLE_BACK; k++) enable_history[k] <= 1'b0;
      for (int k = 0; k <= DECISION_BACK; k++) decided[k] <= 1'b0;
      acquired_before <= 1'b0;
    end else begin
      rot_history[0]    <= rot_data;
      enable_history[0] <= nco_enable;
      decided[0]        <= decision_valid;
      decided_age[0]    <= header_age;
      decided_slot[0]   <= header_slot;
      decided_fix_x[0]  <= fix_x;
      decided_fix_y[0]  <= fix_y;
      decided_header[0] <= mark_header;
      decided_slip_x[0] <= mark_slip_x;
      decided_slip_y[0] <= mark_slip_y;
      decided_set[0]    <= acquired_set;
      decided_clear[0]  <= acquired_clear;
      for (int k = 1; k <= ROT_BACK; k++) rot_history[k] <= rot_history[k-1];
      for (int k = 1; k <= ENABLE_BACK; k++) enable_history[k] <= enable_history[k-1];
      for (int k = 1; k <= DECISION_BACK; k++) begin
        decided[k]        <= decided[k-1];
        decided_age[k]    <= decided_age[k-1];
        decided_slot[k]   <= decided_slot[k-1];
        decided_fix_x[k]  <= decided_fix_x[k-1];
        decided_fix_y[k]  <= decided_fix_y[k-1];
        decided_header[k] <= decided_header[k-1];
        decided_slip_x[k] <= decided_slip_x[k-1];
        decided_slip_y[k] <= decided_slip_y[k-1];
        decided_set[k]    <= decided_set[k-1];
        decided_clear[k]  <= decided_clear[k-1];
      end
      if (decided[DECISION_BACK]) begin
        if (decided_set[DECISION_BACK]) acquired_before <= 1'b1;
        if (decided_clear[DECISION_BACK]) acquired_before <= 1'b0;
      end
    end
  end

  function automatic logic [SLOT_W-1:0] quarter_turns(input logic [SLOT_W-1:0] symbol,
                                                      input logic [1:0] turns);
    logic [SYM_W-1:0] in_phase;
    logic [SYM_W-1:0] quadrature;
    logic [SYM_W-1:0] swap;
    in_phase   = symbol[SYM_W-1:0];
    quadrature = symbol[SLOT_W-1:SYM_W];
    for (int turn = 0; turn < 4; turn++) begin
      if (turn < turns) begin
        swap       = in_phase;
        in_phase   = -quadrature;
        quadrature = swap;
      end
    end
    return {quadrature, in_phase};
  endfunction

  logic [`NYK_CPR_BEAT_W-1:0] expected_data;
  logic [`NYK_CPR_USER_W-1:0] expected_user;
  always_comb begin
    logic [1:0] slot_fix;
    logic       acquired;
    int         reach;
    expected_user = '0;
    acquired = acquired_before;
    for (int k = DECISION_BACK; k >= 1; k--) begin
      reach = k + int'(decided_age[k]);
      if (decided[k] && reach >= HEADER_AGE_NOW) begin
        if (decided_set[k]) acquired = 1'b1;
        if (decided_clear[k]) acquired = 1'b0;
      end
      if (decided[k] && reach == HEADER_AGE_NOW && decided_header[k]) begin
        expected_user[`NYK_CPR_USER_HEADER] = 1'b1;
        expected_user[`NYK_CPR_USER_HEADER_SLOT] = decided_slot[k];
      end
      if (decided[k] && reach == HEADER_AGE_NOW && decided_slip_x[k])
        expected_user[`NYK_CPR_USER_SLIP_X] = 1'b1;
      if (decided[k] && reach == HEADER_AGE_NOW && decided_slip_y[k])
        expected_user[`NYK_CPR_USER_SLIP_Y] = 1'b1;
    end
    expected_user[`NYK_CPR_USER_ACQUIRED] = acquired;
    if (!enable_history[ENABLE_BACK]) expected_user = '0;

    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_fix = 2'd0;
      for (int k = 1; k <= DECISION_BACK; k++) begin
        reach = k + int'(decided_age[k]);
        if (decided[k] && reach >= HEADER_AGE_NOW &&
            !(reach == HEADER_AGE_NOW && decided_slot[k] && slot < 2))
          slot_fix += (slot % 2 == 0) ? decided_fix_x[k] : decided_fix_y[k];
      end
      if (!enable_history[ENABLE_BACK]) slot_fix = 2'd0;
      expected_data[slot*SLOT_W+:SLOT_W] =
          quarter_turns(rot_history[ROT_BACK][slot*SLOT_W+:SLOT_W], slot_fix);
    end
  end

  a_correction_boundary :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_sym_valid |-> m_sym_data == expected_data)
  else
    $error(
        "output beat %h is not its rotated beat with the pending fixes (%h)",
        $sampled(
            m_sym_data
        ),
        $sampled(
            expected_data
        )
    );

  a_sideband :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_sym_valid |-> m_sym_user == expected_user)
  else
    $error(
        "output sideband %b, expected %b from the decisions",
        $sampled(
            m_sym_user
        ),
        $sampled(
            expected_user
        )
    );

  // CORRECTIONS ONLY AT DECISIONS
  logic fixing;
  assign fixing = decision_valid && (fix_x != 2'd0 || fix_y != 2'd0);

  a_fix_at_header :
  assert property (@(posedge clk) disable iff ($sampled(rst)) fixing |-> mark_header)
  else $error("a correction without a header");

  a_fix_cause :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) fixing && !event_candidate |-> $past(
      correct_enable
  ) && $past(
      state
  ) == `NYK_CPR_STATE_LOCKED)
  else $error("a correction that is neither a candidate nor a corrected slip in lock");

  a_fix_x_slip :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) decision_valid && fix_x != 2'd0 && !event_candidate |-> mark_slip_x && event_slip_x)
  else $error("a correction of X without its slip");

  a_fix_y_slip :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) decision_valid && fix_y != 2'd0 && !event_candidate |-> mark_slip_y && event_slip_y)
  else $error("a correction of Y without its slip");

  a_slip_mark_x :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) mark_slip_x |-> decision_valid && fix_x != 2'd0)
  else $error("a slip mark of X without its correction");

  a_slip_mark_y :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) mark_slip_y |-> decision_valid && fix_y != 2'd0)
  else $error("a slip mark of Y without its correction");

  a_candidate_in_hunt :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) event_candidate |-> decision_valid && $past(
      state
  ) == `NYK_CPR_STATE_HUNT && $past(
      hunt_enable
  ) && state == `NYK_CPR_STATE_PROVISIONAL)
  else $error("a candidate outside the hunt");

  a_slip_in_lock :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) event_slip_x || event_slip_y |-> $past(
      state
  ) == `NYK_CPR_STATE_LOCKED)
  else $error("a slip decided outside LOCKED");

  a_acquired_on_confirmation :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) event_acquired |-> $past(
      state
  ) == `NYK_CPR_STATE_PROVISIONAL && state == `NYK_CPR_STATE_LOCKED)
  else $error("ACQUIRED without a confirmation");

  // EXPECTED HEADER POSITIONS
  // After a candidate or a found header, the next header the tracker finds in
  // PROVISIONAL or LOCKED lies a whole number of frames later, counted in
  // valid beats, with up to the miss limit of frames missed in between.
  logic [31:0] beat_count;
  logic [31:0] count_history     [AGE_MAX];
  logic [31:0] header_beat;
  logic [31:0] last_header_beat;
  logic        last_header_known;
  logic        header_known;
  logic        spacing_legal;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_count <= '0;
      for (int k = 0; k < AGE_MAX; k++) count_history[k] <= '0;
    end else begin
      beat_count <= beat_count + 32'(rot_valid);
      count_history[0] <= beat_count;
      for (int k = 1; k < AGE_MAX; k++) count_history[k] <= count_history[k-1];
    end
  end

  always_comb begin
    int spacing;
    header_known = int'(header_age) < AGE_MAX;
    header_beat = (header_age == '0) ? beat_count : count_history[header_known?header_age-1 : 0];
    spacing = int'(header_beat - last_header_beat);
    spacing_legal = 1'b0;
    for (int frames = 1; frames <= MISSES_MAX + 1; frames++) begin
      for (int rate_sum = 0; rate_sum <= RATE_MAX * frames; rate_sum++) begin
        if (spacing == FRAME_BASE * frames + FRAME_STEP * rate_sum) spacing_legal = 1'b1;
      end
    end
  end

  logic [`NYK_CPR_STATE_W-1:0] previous_state;
  logic                        tracked_header;

  always_ff @(posedge clk) begin
    if (rst) previous_state <= `NYK_CPR_STATE_HUNT;
    else previous_state <= state;
  end

  assign tracked_header = decision_valid && mark_header && !event_candidate &&
      (previous_state == `NYK_CPR_STATE_PROVISIONAL || previous_state == `NYK_CPR_STATE_LOCKED);

  always_ff @(posedge clk) begin
    if (rst) begin
      last_header_known <= 1'b0;
      last_header_beat  <= '0;
    end else if (decision_valid && (event_candidate || tracked_header)) begin
      last_header_known <= header_known;
      last_header_beat  <= header_beat;
    end else if (state == `NYK_CPR_STATE_HUNT) begin
      last_header_known <= 1'b0;
    end
  end

  a_header_expected :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) tracked_header && header_known && last_header_known |-> spacing_legal)
  else
    $error(
        "header found %0d valid beats after the last one, not a whole number of frames",
        $sampled(
            header_beat - last_header_beat
        )
    );

  // COVER
  // Every rotation at acquisition, in each polarization
  for (genvar turns = 0; turns < 4; turns++) begin : g_acquisition
    c_candidate_x :
    cover property (@(posedge clk) disable iff (rst) event_candidate && fix_x == turns);
    c_candidate_y :
    cover property (@(posedge clk) disable iff (rst) event_candidate && fix_y == turns);
  end

  // Slips of each size in each polarization, corrected
  for (genvar turns = 1; turns < 4; turns++) begin : g_slip
    c_slip_x :
    cover property (@(posedge clk) disable iff (rst) mark_slip_x && fix_x == turns);
    c_slip_y :
    cover property (@(posedge clk) disable iff (rst) mark_slip_y && fix_y == turns);
  end

  c_slip_uncorrected :
  cover property (@(posedge clk) disable iff (rst) (event_slip_x || event_slip_y) && !fixing);
  c_acquired :
  cover property (@(posedge clk) disable iff (rst) event_acquired);
  c_found :
  cover property (@(posedge clk) disable iff (rst) event_found);
  c_missed :
  cover property (@(posedge clk) disable iff (rst) event_missed);
  c_lock_lost :
  cover property (@(posedge clk) disable iff (rst) event_lock_lost);
  c_header_slot_2 :
  cover property (@(posedge clk) disable iff (rst) mark_header && header_slot);
  c_acquired_out :
  cover property (@(posedge clk) disable iff (rst) m_sym_valid && m_sym_user[`NYK_CPR_USER_ACQUIRED]);

  // Register writes in traffic
  localparam int SETTINGS = 6;
  localparam logic [SETTINGS*12-1:0] SETTING_ADDRESSES = {
    `NYK_CPR_REG_CONTROL,
    `NYK_CPR_REG_LEVEL,
    `NYK_CPR_REG_WINDOW,
    `NYK_CPR_REG_LOOP_GAIN,
    `NYK_CPR_REG_HEADER_CONFIG,
    `NYK_CPR_REG_FREQUENCY
  };
  for (genvar setting = 0; setting < SETTINGS; setting++) begin : g_write_in_traffic
    c_write :
    cover property (@(posedge clk) disable iff (rst)
        s_axil_awvalid && s_axil_awready && m_sym_valid && s_sym_valid &&
        (s_axil_awaddr & 12'hFFC) == SETTING_ADDRESSES[setting*12+:12]);
  end

  // Gaps, and a header with a gap inside, within and beyond the allowed length
  c_gap :
  cover property (@(posedge clk) disable iff (rst) $fell(s_sym_valid) ##[1:$] $rose(s_sym_valid));
  c_long_gap :
  cover property (@(posedge clk) disable iff (rst) !s_sym_valid [* 17] ##1 s_sym_valid);
  c_header_gap :
  cover property (@(posedge clk) disable iff (rst)
      decision_valid && mark_header && header_age > 6'd15 && header_age <= 6'd30);
  c_header_gap_beyond :
  cover property (@(posedge clk) disable iff (rst) decision_valid && mark_header && header_age > 6'd30);

  // All-zero and -128 symbols at the input
  c_zero_beat :
  cover property (@(posedge clk) disable iff (rst) s_sym_valid && s_sym_data == '0);
  c_minimum_symbol :
  cover property (@(posedge clk) disable iff (rst) s_sym_valid && s_sym_data[SYM_W-1:0] == SYM_MIN);

endmodule
