`timescale 1ns / 1ps

module tb_nyk_cpr_frame;
  import nyk_tb_pkg::*;

  // DESIGN
  logic        clk = 1'b0;
  logic        rst;
  logic [63:0] rot_data;
  logic        rot_valid;
  logic [ 5:0] level;
  logic [ 2:0] threshold;
  logic [ 2:0] slip_threshold;
  logic        hunt_enable;
  logic        correct_enable;
  logic        decision_valid;
  logic [ 1:0] fix_x;
  logic [ 1:0] fix_y;
  logic [ 5:0] header_age;
  logic        header_slot;
  logic        mark_header;
  logic        mark_slip_x;
  logic        mark_slip_y;
  logic        acquired_set;
  logic        acquired_clear;
  logic        event_candidate;
  logic        event_acquired;
  logic        event_found;
  logic        event_missed;
  logic        event_word_failed;
  logic        event_slip_x;
  logic        event_slip_y;
  logic        event_lock_lost;
  logic [ 1:0] state;
  logic [ 2:0] misses;
  logic [ 3:0] rate;

  always #1 clk = ~clk;

  nyk_cpr_frame dut (
      .clk              (clk),
      .rst              (rst),
      .rot_data         (rot_data),
      .rot_valid        (rot_valid),
      .level            (level),
      .threshold        (threshold),
      .slip_threshold   (slip_threshold),
      .hunt_enable      (hunt_enable),
      .correct_enable   (correct_enable),
      .decision_valid   (decision_valid),
      .fix_x            (fix_x),
      .fix_y            (fix_y),
      .header_age       (header_age),
      .header_slot      (header_slot),
      .mark_header      (mark_header),
      .mark_slip_x      (mark_slip_x),
      .mark_slip_y      (mark_slip_y),
      .acquired_set     (acquired_set),
      .acquired_clear   (acquired_clear),
      .event_candidate  (event_candidate),
      .event_acquired   (event_acquired),
      .event_found      (event_found),
      .event_missed     (event_missed),
      .event_word_failed(event_word_failed),
      .event_slip_x     (event_slip_x),
      .event_slip_y     (event_slip_y),
      .event_lock_lost  (event_lock_lost),
      .state            (state),
      .misses           (misses),
      .rate             (rate)
  );

  // STREAM
  // Frame symbols in line order, four to a valid beat. A symbol can carry a
  // channel slip that starts with its beat and a gap of invalid cycles before it.
  typedef struct {
    logic [3:0] nibble;
    bit edge_value;
    int boundary_axis;  // 1 I or 2 Q sent exactly on a decision boundary
    bit boundary_zero;  // at 0 rather than at 2A
    int reset_cycles;  // reset with an idle input before this symbol's beat
    int slip_x;
    int slip_y;
    int gap;
  } symbol_t;

  localparam int FixDelay = 5;  // decision pulse to the first rot_data beat under the new K
  localparam int Drain = 40;

  symbol_t stream[$];
  nyk_rng rng;
  string case_name;
  string out_dir;
  int in_file;
  int out_file;
  int cycle = 0;
  int errors = 0;

  // channel rotation and the corrections K it sees through the feedback
  int channel_x = 0;
  int channel_y = 0;
  int correction_x = 0;
  int correction_y = 0;
  int fix_cycle[$];
  int fix_amount_x[$];
  int fix_amount_y[$];

  real gap_probability = 0.0;
  int noise = 0;
  real edge_probability = 0.0;

  // transmitter's rate state
  int tx_rate = 0;
  int tx_next = 0;
  int tx_countdown = 0;

  // FRAME BUILDER
  function automatic void push_symbol(logic [3:0] nibble);
    symbol_t symbol;
    symbol.nibble = nibble;
    symbol.edge_value = rng.chance(edge_probability);
    symbol.boundary_axis = 0;
    symbol.boundary_zero = 0;
    symbol.reset_cycles = 0;
    symbol.slip_x = 0;
    symbol.slip_y = 0;
    symbol.gap = 0;
    stream.push_back(symbol);
  endfunction

  function automatic void push_random(int count);
    for (int i = 0; i < count; i++) push_symbol(4'(rng.below(16)));
  endfunction

  // Flip count distinct alignment bits of one polarization
  function automatic void flip_alignment(ref logic [127:0] header, input int polarization,
                                         input int count);
    int order[32];
    for (int i = 0; i < 32; i++) order[i] = i;
    for (int i = 31; i > 0; i--) begin
      int j = rng.below(i + 1);
      int keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end
    for (int i = 0; i < count && i < 32; i++) begin
      int symbol = 2 * (order[i] / 4) + polarization;
      header[4*symbol+order[i]%4] ^= 1'b1;
    end
  endfunction

  function automatic logic [31:0] next_word();
    return control_word(tx_rate, tx_next, tx_countdown, rng.below(9));
  endfunction

  function automatic void advance_tx();
    if (tx_countdown > 0) tx_countdown--;
    else tx_rate = tx_next;
  endfunction

  function automatic void announce(int new_rate);
    tx_next = new_rate;
    tx_countdown = 3;
  endfunction

  // Quarter turn of a symbol's bits (sI, aI, sQ, aQ) -> (not sQ, aQ, sI, aI)
  function automatic logic [3:0] turn_nibble(logic [3:0] nibble, int turns);
    for (int t = 0; t < turns; t++) nibble = {nibble[1], nibble[0], nibble[3], ~nibble[2]};
    return nibble;
  endfunction

  // kind: 0 data, 1 fill, 2 no header. word_damage: bit 0 the first copy,
  // bit 1 the second, 3 the same bits in both so that every reading fails.
  // header_turns_x and header_turns_y turn the alignment symbols alone.
  function automatic void push_frame(
      int kind = 0, int frame_rate = -1, logic [31:0] word = '0, bit use_word = 0, int errors_x = 0,
      int errors_y = 0, int word_damage = 0, int slip_x = 0, int slip_y = 0, int header_gap = 0,
      int gap_symbol = 8, int word_boundaries = 0, int header_turns_x = 0, int header_turns_y = 0);
    logic [127:0] header;
    int frame_symbols;
    int slip_at;
    int first;
    if (frame_rate < 0) frame_rate = tx_rate;
    if (!use_word) word = next_word();
    frame_symbols = 4 * frame_period(frame_rate);
    first = stream.size();
    if (kind == 2) begin
      push_random(frame_symbols);
    end else begin
      header[63:0]   = (kind == 1) ? ~AlignWord : AlignWord;
      header[95:64]  = word;
      header[127:96] = word;
      for (int m = 0; m < 16; m++) begin
        header[4*m+:4] =
            turn_nibble(header[4*m+:4], (m % 2 == 0) ? header_turns_x : header_turns_y);
      end
      flip_alignment(header, 0, errors_x);
      flip_alignment(header, 1, errors_y);
      if (word_damage != 0) begin
        int positions[3];
        for (int i = 0; i < 3; i++) positions[i] = rng.below(32);
        for (int i = 0; i < 3; i++) begin
          if (word_damage[0]) header[64+positions[i]] ^= 1'b1;
          if (word_damage[1]) header[96+((word_damage==3)?positions[i] : rng.below(32))] ^= 1'b1;
        end
      end
      for (int m = 0; m < 32; m++) push_symbol(header[4*m+:4]);
      push_random(frame_symbols - 32);
      // Put an axis of the same symbol of both copies on a boundary where
      // the sent bits read the same: 0 for s = a = 0, 2A for a = 0.
      for (int i = 0; i < word_boundaries; i++) begin
        int m = 16 + rng.below(8);
        int axis = 1 + rng.below(2);
        bit zero = rng.chance(0.5);
        bit sign_bit = header[4*m+2*(axis-1)];
        bit amplitude_bit = header[4*m+2*(axis-1)+1];
        if (!amplitude_bit && (!zero || !sign_bit)) begin
          for (int copy = 0; copy < 2; copy++) begin
            stream[first+m+8*copy].boundary_axis = axis;
            stream[first+m+8*copy].boundary_zero = zero;
          end
        end
      end
    end
    if (header_gap > 0) stream[first+gap_symbol].gap = header_gap;
    if (slip_x != 0 || slip_y != 0) begin
      slip_at = first + 64 + rng.below(frame_symbols - 128);
      stream[slip_at].slip_x = slip_x;
      stream[slip_at].slip_y = slip_y;
    end
    if (!use_word) advance_tx();
  endfunction

  // SYMBOL MAPPING
  function automatic int coordinate(bit sign_bit, bit amplitude_bit);
    int value = (amplitude_bit ? 3 : 1) * int'(level);
    return sign_bit ? -value : value;
  endfunction

  function automatic logic [15:0] map_symbol(symbol_t symbol, int turns);
    int value_i = coordinate(symbol.nibble[0], symbol.nibble[1]);
    int value_q = coordinate(symbol.nibble[2], symbol.nibble[3]);
    int keep;
    if (symbol.boundary_axis == 1) value_i = symbol.boundary_zero ? 0 : 2 * value_i;
    if (symbol.boundary_axis == 2) value_q = symbol.boundary_zero ? 0 : 2 * value_q;
    for (int t = 0; t < turns; t++) begin
      keep = value_i;
      value_i = -value_q;
      value_q = keep;
    end
    if (noise > 0 && symbol.boundary_axis == 0) begin
      value_i += rng.below(2 * noise + 1) - noise;
      value_q += rng.below(2 * noise + 1) - noise;
    end
    // values on a decision boundary
    if (symbol.edge_value) begin
      case (rng.below(
          4
      ))
        0: value_i = 0;
        1: value_q = 0;
        2: value_i = (value_i < 0) ? -2 * int'(level) : 2 * int'(level);
        default: value_q = (value_q < 0) ? -2 * int'(level) : 2 * int'(level);
      endcase
    end
    if (value_i > 127) value_i = 127;
    if (value_i < -127) value_i = -127;
    if (value_q > 127) value_q = 127;
    if (value_q < -127) value_q = -127;
    return {8'(value_q), 8'(value_i)};
  endfunction

  // CYCLES
  task automatic drive_cycle(bit valid, bit reset_now, symbol_t symbols[4]);
    @(negedge clk);
    while (fix_cycle.size() > 0 && fix_cycle[0] <= cycle) begin
      void'(fix_cycle.pop_front());
      correction_x = (correction_x + fix_amount_x.pop_front()) % 4;
      correction_y = (correction_y + fix_amount_y.pop_front()) % 4;
    end
    rst = reset_now;
    rot_valid = valid;
    if (valid) begin
      for (int slot = 0; slot < 4; slot++) begin
        int turns = (slot % 2 == 0) ? channel_x + correction_x : channel_y + correction_y;
        rot_data[16*slot+:16] = map_symbol(symbols[slot], turns % 4);
      end
    end else begin
      rot_data = {rng.next()};
    end
    $fdisplay(in_file, "%0d %0d %0d %016h %0d %0d %0d %0d %0d", cycle, rst, rot_valid, rot_data,
              level, threshold, slip_threshold, hunt_enable, correct_enable);
    $fdisplay(
        out_file,
        "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        cycle, decision_valid, fix_x, fix_y, header_age, header_slot, mark_header, mark_slip_x,
        mark_slip_y, acquired_set, acquired_clear, event_candidate, event_acquired, event_found,
        event_missed, event_word_failed, event_slip_x, event_slip_y, event_lock_lost, state,
        misses, rate);
    check_outputs();
    if (decision_valid && !rst) begin
      fix_cycle.push_back(cycle + FixDelay);
      fix_amount_x.push_back(int'(fix_x));
      fix_amount_y.push_back(int'(fix_y));
    end
    cycle++;
  endtask

  // Marks, fixes and the header fields belong to a decision
  function automatic void check_outputs();
    if (!decision_valid && (fix_x != 0 || fix_y != 0 || header_age != 0 || header_slot ||
        mark_header || mark_slip_x || mark_slip_y || acquired_set || acquired_clear ||
        event_candidate || event_acquired || event_found || event_missed || event_word_failed ||
        event_slip_x || event_slip_y || event_lock_lost)) begin
      errors++;
      $display("ERROR: cycle %0d, decision fields without decision_valid", cycle);
    end
    if ((mark_slip_x && fix_x == 0) || (mark_slip_y && fix_y == 0)) begin
      errors++;
      $display("ERROR: cycle %0d, slip mark without a fix", cycle);
    end
  endfunction

  task automatic idle(int count = 1);
    symbol_t none[4];
    for (int i = 0; i < count; i++) drive_cycle(0, 0, none);
  endtask

  task automatic reset_block(int count = 3, bit idle_input = 0);
    symbol_t none[4];
    for (int i = 0; i < count; i++) drive_cycle(!idle_input && rng.chance(0.5), 1, none);
    correction_x = 0;
    correction_y = 0;
    fix_cycle.delete();
    fix_amount_x.delete();
    fix_amount_y.delete();
  endtask

  task automatic send();
    symbol_t beat[4];
    int gap;
    int reset_cycles;
    while (stream.size() >= 4) begin
      gap = 0;
      reset_cycles = 0;
      for (int slot = 0; slot < 4; slot++) begin
        beat[slot] = stream.pop_front();
        if (beat[slot].gap > gap) gap = beat[slot].gap;
        if (beat[slot].reset_cycles > reset_cycles) reset_cycles = beat[slot].reset_cycles;
        channel_x = (channel_x + beat[slot].slip_x) % 4;
        channel_y = (channel_y + beat[slot].slip_y) % 4;
      end
      if (reset_cycles > 0) reset_block(reset_cycles, 1);
      idle(gap);
      while (rng.chance(gap_probability)) idle();
      drive_cycle(1, 0, beat);
    end
  endtask

  // Random lead-in that puts the next frame in slot 0 or slot 2
  function automatic int push_lead(int slot2 = -1);
    if (slot2 < 0) slot2 = rng.below(2);
    push_random(4 * rng.below(40) + 2 * slot2);
    return slot2;
  endfunction

  // Trailing symbols so that a stream ends on a whole beat
  function automatic void push_tail();
    push_random((4 - stream.size() % 4) % 4 + 4 * 16);
  endfunction

  function automatic void defaults();
    threshold = 3'd6;
    slip_threshold = 3'd4;
    hunt_enable = 1'b1;
    correct_enable = 1'b1;
  endfunction

  function automatic void new_link(int start_rate);
    tx_rate = start_rate;
    tx_next = start_rate;
    tx_countdown = 0;
  endfunction

  // CASES
  task automatic acquire(int kind);
    for (int turns = 0; turns < 16; turns++) begin
      int first;
      int slot2;
      // Every other round resets inside the first header, after its first
      // beat, which must then never be tested.
      if (turns % 2 == 0) reset_block();
      level = 6'(16 + rng.below(25));
      channel_x = turns % 4;
      channel_y = turns / 4;
      new_link(rng.below(9));
      slot2 = push_lead();
      first = stream.size();
      if (turns % 2 == 1) push_frame(.kind(kind));
      if (turns % 2 == 1) stream[first+4-2*slot2].reset_cycles = 3;
      for (int f = 0; f < 3; f++) begin
        push_frame(.kind(kind), .errors_x(rng.below(3)), .errors_y(rng.below(3)),
                   .word_boundaries(4));
      end
      push_tail();
      send();
    end
  endtask

  task automatic lock_link(int kind = 0, int start_rate = -1);
    new_link(start_rate < 0 ? rng.below(9) : start_rate);
    void'(push_lead());
    push_frame(.kind(kind));
    push_frame(.kind(kind));
  endtask

  task automatic case_confirm_fail();
    level = 6'd32;
    // no second header
    new_link(2);
    void'(push_lead());
    push_frame();
    push_frame(.kind(2));
    push_frame();
    push_frame();
    push_frame();
    push_tail();
    send();
    // second header turned by a slip
    reset_block();
    channel_x = 1;
    new_link(5);
    void'(push_lead(1));
    push_frame(.slip_y(2));
    push_frame();
    push_frame();
    push_frame();
    push_tail();
    send();
    // second header with too many errors in X, and a threshold of 3
    reset_block();
    threshold = 3'd3;
    new_link(0);
    void'(push_lead(0));
    push_frame(.errors_x(2));
    push_frame(.errors_x(4));
    push_frame(.errors_x(1), .errors_y(3));
    push_frame();
    push_tail();
    send();
  endtask

  task automatic case_slip();
    int amounts[9][2] = '{
        '{1, 0},
        '{2, 0},
        '{3, 0},
        '{0, 1},
        '{0, 2},
        '{0, 3},
        '{1, 3},
        '{2, 2},
        '{3, 1}
    };
    level = 6'd28;
    lock_link();
    for (int i = 0; i < 9; i++) begin
      push_frame(.slip_x(amounts[i][0]), .slip_y(amounts[i][1]), .errors_x(rng.below(5)),
                 .errors_y(rng.below(5)));
      push_frame();
    end
    // a slip beyond the slip threshold is not decided
    push_frame(.slip_x(1), .errors_x(1));
    push_frame(.errors_x(5));
    push_frame();
    push_frame();
    push_tail();
    send();
  endtask

  task automatic case_slip_word_failed();
    level = 6'd36;
    lock_link(0, 4);
    push_frame();
    push_frame(.slip_x(1));
    // slip at a known position whose word fails: corrected
    push_frame(.word_damage(3), .slip_y(2));
    // slips at searched positions whose words fail: not corrected
    push_frame(.word_damage(3), .slip_x(3));
    push_frame(.word_damage(3));
    // both slips at a searched position with a valid word: corrected
    push_frame();
    push_frame(.word_damage(1));
    push_frame(.word_damage(2));
    push_frame();
    push_tail();
    send();
  endtask

  task automatic case_search();
    level = 6'd30;
    lock_link(0, 3);
    push_frame();
    // announced change
    announce(6);
    for (int f = 0; f < 6; f++) push_frame();
    // change without an announcement: valid word with an unexpected CURRENT
    tx_rate = 1;
    tx_next = 1;
    push_frame();
    push_frame();
    push_frame();
    // change whose announcements all fail
    announce(7);
    for (int f = 0; f < 4; f++) push_frame(.word_damage(3));
    push_frame(.word_damage(3));
    push_frame();
    push_frame();
    // lost header inside a search
    push_frame(.word_damage(3));
    push_frame(.kind(2));
    push_frame();
    push_frame();
    // announced change with fill frames and one lost word
    announce(0);
    push_frame(.kind(1));
    push_frame(.kind(1), .word_damage(3));
    push_frame(.kind(1));
    push_frame(.kind(1));
    push_frame(.kind(1));
    push_frame(.kind(1));
    push_tail();
    send();
  endtask

  task automatic case_missed_word();
    level = 6'd32;
    threshold = 3'd2;
    lock_link(0, 2);
    push_frame();
    // missed headers at a known position whose words are accepted, with the
    // nearest patterns away from rotation 0
    push_frame(.errors_x(4), .errors_y(4), .header_turns_x(1), .header_turns_y(3));
    push_frame();
    push_frame(.errors_x(5), .errors_y(3), .header_turns_y(2));
    push_frame();
    // missed headers whose words fail
    push_frame(.errors_x(4), .errors_y(4), .word_damage(3));
    push_frame();
    push_frame(.errors_x(3), .errors_y(5), .header_turns_x(2), .word_damage(3));
    push_frame();
    // a missed header with a valid word at an unexpected rate, taken at the length found
    tx_rate = 5;
    tx_next = 5;
    push_frame(.errors_x(4), .errors_y(4));
    push_frame();
    push_frame();
    // slips at searched positions whose words are valid only with a polarization at rotation 0
    push_frame(.word_damage(3));
    push_frame(.header_turns_y(1));
    push_frame(.header_turns_x(3), .header_turns_y(2), .errors_x(1));
    push_frame();
    push_frame();
    push_tail();
    send();
  endtask

  task automatic case_loss();
    level = 6'd32;
    for (int round = 0; round < 2; round++) begin
      lock_link(round, 2 + 4 * round);
      push_frame();
      push_frame();
      for (int f = 0; f < 8; f++) push_frame(.kind(2));
      push_frame();
      push_frame();
      push_frame();
      push_tail();
      send();
    end
  endtask

  task automatic case_hunt_correct();
    level = 6'd24;
    // headers with the hunt off are not searched
    hunt_enable = 1'b0;
    channel_x = 2;
    channel_y = 3;
    lock_link(0, 1);
    push_frame();
    push_frame();
    send();
    hunt_enable = 1'b1;
    push_frame();
    push_frame();
    push_frame();
    send();
    // the hunt setting does not matter once locked
    hunt_enable = 1'b0;
    push_frame();
    push_frame();
    send();
    // slips with the correction off are counted at every header
    correct_enable = 1'b0;
    push_frame(.slip_x(1), .slip_y(3));
    push_frame();
    push_frame();
    send();
    correct_enable = 1'b1;
    push_frame();
    push_frame();
    // loss with the hunt off, then the hunt again
    for (int f = 0; f < 8; f++) push_frame(.kind(2));
    push_frame();
    push_frame();
    send();
    hunt_enable = 1'b1;
    push_frame();
    push_frame();
    push_frame();
    push_tail();
    send();
  endtask

  task automatic case_header_gaps();
    int gaps[8] = '{1, 5, 14, 15, 16, 17, 30, 60};
    level = 6'd32;
    for (int round = 0; round < 2; round++) begin
      reset_block();
      channel_x = rng.below(4);
      channel_y = rng.below(4);
      new_link(rng.below(9));
      void'(push_lead(round));
      for (int i = 0; i < 8; i++) begin
        push_frame(.header_gap(gaps[i]), .gap_symbol(4 + rng.below(24)));
      end
      gap_probability = 0.05;
      push_frame(.slip_x(2));
      push_frame(.header_gap(20), .gap_symbol(2));
      push_frame();
      push_tail();
      send();
      gap_probability = 0.0;
    end
  endtask

  task automatic case_random();
    gap_probability = 0.03;
    noise = 12;
    edge_probability = 0.02;
    for (int round = 0; round < 3; round++) begin
      reset_block(1 + rng.below(4));
      level = 6'(20 + rng.below(12));
      noise = int'(level) / 2;
      channel_x = rng.below(4);
      channel_y = rng.below(4);
      new_link(rng.below(9));
      void'(push_lead());
      for (int f = 0; f < 16; f++) begin
        int kind = rng.chance(0.1) ? 2 : rng.below(2);
        if (tx_countdown == 0 && tx_rate == tx_next && rng.chance(0.2)) announce(rng.below(9));
        push_frame(
            .kind(kind), .errors_x(rng.below(6)), .errors_y(rng.below(6)),
            .word_boundaries(rng.below(3)), .word_damage(rng.chance(0.2) ? 1 + rng.below(3) : 0),
            .slip_x(rng.chance(0.1) ? 1 + rng.below(3) : 0),
            .slip_y(rng.chance(0.1) ? 1 + rng.below(3) : 0),
            .header_gap(rng.chance(0.2) ? 1 + rng.below(30) : 0), .gap_symbol(rng.below(32)));
        send();
        // settings change between frames, read by the decisions from a known cycle
        if (rng.chance(0.3)) threshold = 3'(2 + rng.below(5));
        if (rng.chance(0.3)) slip_threshold = 3'(rng.below(5));
        if (rng.chance(0.1)) correct_enable = ~correct_enable;
        if (rng.chance(0.1)) hunt_enable = ~hunt_enable;
      end
      push_tail();
      send();
      defaults();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("case=%s", case_name)) case_name = "acquire_data";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    rng = new(longint'(seed));
    in_file = $fopen({out_dir, "/frame_in.trc"}, "w");
    out_file = $fopen({out_dir, "/frame_out.trc"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot write the traces in %s", out_dir);
    level = 6'd32;
    defaults();
    rst = 1'b1;
    rot_valid = 1'b0;
    rot_data = '0;
    reset_block(4);

    case (case_name)
      "acquire_data": acquire(0);
      "acquire_fill": acquire(1);
      "confirm_fail": case_confirm_fail();
      "slip": case_slip();
      "slip_word_failed": case_slip_word_failed();
      "search": case_search();
      "missed_word": case_missed_word();
      "loss": case_loss();
      "hunt_correct": case_hunt_correct();
      "header_gaps": case_header_gaps();
      "random": case_random();
      default: $fatal(1, "unknown case %s", case_name);
    endcase
    idle(Drain);

    $fclose(in_file);
    $fclose(out_file);
    $display("%s: %0d cycles, %0d bench errors", case_name, cycle, errors);
    if (errors != 0) $fatal(1, "bench checks failed");
    $finish;
  end

endmodule
