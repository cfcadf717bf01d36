package nyk_cpr_tb_pkg;
  import nyk_tb_pkg::*;

  // BLOCK CONSTANTS
  localparam int Latency = 64;
  localparam int Lift = 256;
  localparam int SymbolsPerBeat = 4;
  localparam int HeaderSymbols = 32;
  localparam real SymbolRate = 1.2e9;
  localparam real TwoPi = 6.283185307179586;

  // 16QAM MAPPING
  // Line bits sI, aI, sQ, aQ of one symbol, as multiples of the level A
  function automatic int axis_level(bit sign_bit, bit amplitude_bit);
    return (sign_bit ? -1 : 1) * (amplitude_bit ? 3 : 1);
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // TRANSMITTED FRAME
  class nyk_cpr_frame_record;
    int index;
    int start;  // stream symbol of frame symbol 0
    int symbols;
    int rate;
    int next_rate;
    int countdown;
    int request;
    bit fill;
    string mode;
    bit [31:0] word;
    bit info[];
  endclass

  // LINE
  // The peer's frames as one stream of 4-bit symbols. Stream symbol s is
  // slot s mod 4 of line beat s / 4, so a frame that starts at an odd pair of
  // symbols starts in slot 2. Past the last frame the line carries random
  // symbols.
  class nyk_cpr_line;
    bit [3:0] symbols[$];
    nyk_cpr_frame_record frames[$];
    nyk_rng rng;

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void add_noise(int count);
      for (int k = 0; k < count; k++) symbols.push_back(4'(rng.next() >> 60));
    endfunction

    function void add_frame(nyk_frame frame);
      nyk_cpr_frame_record record;
      record = new;
      record.index = frame.index;
      record.start = symbols.size();
      record.symbols = frame.line.size() / 4;
      record.rate = frame.rate;
      record.next_rate = frame.next_rate;
      record.countdown = frame.countdown;
      record.request = frame.request;
      record.fill = frame.fill;
      record.mode = frame.mode;
      record.word = frame.word;
      record.info = frame.info;
      for (int m = 0; m < record.symbols; m++) begin
        bit [3:0] nibble;
        for (int i = 0; i < 4; i++) nibble[i] = frame.beats[m/4][4*(m%4)+i];
        symbols.push_back(nibble);
      end
      frames.push_back(record);
    endfunction

    function bit [3:0] symbol(int stream_index);
      while (stream_index >= symbols.size()) add_noise(4096);
      return symbols[stream_index];
    endfunction

    function bit [15:0] beat(int index);
      bit [15:0] bits;
      for (int m = 0; m < 4; m++) bits[4*m+:4] = symbol(4 * index + m);
      return bits;
    endfunction

    // Stream symbol of a case position: symbol `offset` of frame `frame`,
    // or the absolute stream symbol `offset` when frame is negative.
    function int position(int frame, int offset);
      if (frame < 0) return offset;
      if (frame >= frames.size()) return -1;
      return frames[frame].start + offset;
    endfunction
  endclass

  // HEADER CORRUPTION
  // Applied to the line beats of a frame before it joins the stream. Frame
  // bits 64..95 and 96..127 are the two copies of the control word.
  function automatic void corrupt_header(nyk_frame frame, nyk_rng rng, int previous_rate);
    int position;
    bit [31:0] word;
    case (frame.mode)
      "cw_bad": begin
        // the same payload bits in both copies, so the combined word fails too
        for (int k = 0; k < 3; k++) begin
          position = rng.below(16);
          frame.beats[4+position/16][position%16] ^= 1'b1;
          frame.beats[6+position/16][position%16] ^= 1'b1;
        end
      end
      "cw_first_bad": begin
        for (int k = 0; k < 3; k++) begin
          position = rng.below(32);
          frame.beats[4+position/16][position%16] ^= 1'b1;
        end
      end
      "cw_second_bad": begin
        for (int k = 0; k < 3; k++) begin
          position = rng.below(32);
          frame.beats[6+position/16][position%16] ^= 1'b1;
        end
      end
      "cw_old": begin
        word = control_word(previous_rate, previous_rate, 0, frame.request);
        for (int j = 0; j < 32; j++) begin
          frame.beats[4+j/16][j%16] = word[j];
          frame.beats[6+j/16][j%16] = word[j];
        end
      end
      "align_random": begin
        for (int j = 0; j < 64; j++) frame.beats[j/16][j%16] = 1'(rng.next() >> 63);
      end
      "align_random_x", "align_random_y": begin
        // frame symbol m is in X for even m
        for (int m = (frame.mode == "align_random_x") ? 0 : 1; m < 16; m += 2) begin
          for (int i = 0; i < 4; i++) frame.beats[m/4][4*(m%4)+i] = 1'(rng.next() >> 63);
        end
      end
      default: ;
    endcase
  endfunction

  // CHANNEL EVENT
  class nyk_cpr_event;
    int position;  // stream symbol from which it acts
    string kind;
    string polarization;
    real value;
    int count;
  endclass

  // SYMBOL CHANNEL
  // Every symbol time carries one symbol of each polarization. The phase of
  // polarization p is the common Wiener and frequency phase plus its own
  // static phase and steps, all in turns. Noise is referred to the received
  // level, so a level error leaves Es/N0 alone.
  class nyk_cpr_channel;
    nyk_rng rng;
    int level;
    real gain;
    real esn0_db;
    real linewidth;
    real frequency;
    real common_phase;
    real wiener_phase;
    real static_phase[2];
    real step_phase[2];
    int time_index;
    nyk_cpr_event events[$];
    int next_event;
    int zero_until;
    int saturate_until;
    int forced_axis[int];  // stream symbol to 1 (I), 2 (Q), 3 (both)
    int forced_value[int];
    int fd_log;
    real beat_phase[4];  // channel phase of each slot of the last beat, in turns

    function new(longint unsigned seed, int nominal_level);
      rng = new(seed);
      level = nominal_level;
      gain = 1.0;
      esn0_db = 100.0;
      linewidth = 0.0;
      frequency = 0.0;
      common_phase = 0.0;
      wiener_phase = 0.0;
      static_phase = '{0.0, 0.0};
      step_phase = '{0.0, 0.0};
      time_index = -1;
      next_event = 0;
      zero_until = -1;
      saturate_until = -1;
      fd_log = 0;
    endfunction

    function void add_event(int position, string kind, string polarization, real value,
                            int count);
      nyk_cpr_event item;
      int slot;
      item = new;
      item.position = position;
      item.kind = kind;
      item.polarization = polarization;
      item.value = value;
      item.count = count;
      // kept in position order, the order of the case for equal positions
      slot = events.size();
      while (slot > 0 && events[slot-1].position > position) slot--;
      events.insert(slot, item);
    endfunction

    function void apply(nyk_cpr_event item, int cycle);
      case (item.kind)
        "esn0": esn0_db = item.value;
        "linewidth": linewidth = item.value;
        "frequency": frequency = item.value;
        "level": gain = item.value;
        "phase": begin
          if (item.polarization != "y") static_phase[0] = item.value;
          if (item.polarization != "x") static_phase[1] = item.value;
        end
        "step": begin
          if (item.polarization != "y") step_phase[0] += item.value;
          if (item.polarization != "x") step_phase[1] += item.value;
        end
        "zero": zero_until = item.position + item.count;
        "saturate": saturate_until = item.position + item.count;
        default: ;
      endcase
      if (fd_log != 0) begin
        $fdisplay(fd_log, "%0d %0d %s %s %0g %0d", cycle, item.position, item.kind,
                  item.polarization, item.value, item.count);
      end
    endfunction

    function void advance_time();
      time_index++;
      if (time_index == 0) return;
      if (linewidth > 0.0) begin
        wiener_phase += $sqrt(TwoPi * linewidth / SymbolRate) * rng.gauss() / TwoPi;
        wiener_phase -= $floor(wiener_phase);
      end
      common_phase += frequency / SymbolRate;
      common_phase -= $floor(common_phase);
    endfunction

    function real phase_of(int polarization);
      return wiener_phase + common_phase + static_phase[polarization] +
          step_phase[polarization];
    endfunction

    static function int quantize(real value);
      return clamp(int'($floor(value + 0.5)), -128, 127);
    endfunction

    // One line beat of 16 bits as one beat of four symbols
    function bit [63:0] beat(int index, bit [15:0] bits, int cycle);
      bit [63:0] data;
      int position;
      int polarization;
      int ideal_i;
      int ideal_q;
      int out_i;
      int out_q;
      real angle;
      real amplitude;
      real sigma;
      real rotated_i;
      real rotated_q;
      for (int m = 0; m < 4; m++) begin
        position = 4 * index + m;
        if (m % 2 == 0) advance_time();
        while (next_event < events.size() && events[next_event].position <= position) begin
          apply(events[next_event], cycle);
          next_event++;
        end
        polarization = m % 2;
        ideal_i = axis_level(bits[4*m], bits[4*m+1]);
        ideal_q = axis_level(bits[4*m+2], bits[4*m+3]);
        beat_phase[m] = phase_of(polarization) - $floor(phase_of(polarization));
        angle = TwoPi * phase_of(polarization);
        amplitude = gain * real'(level);
        rotated_i = amplitude * (real'(ideal_i) * $cos(angle) - real'(ideal_q) * $sin(angle));
        rotated_q = amplitude * (real'(ideal_i) * $sin(angle) + real'(ideal_q) * $cos(angle));
        if (esn0_db < 99.0) begin
          sigma = amplitude * $sqrt(5.0 / (10.0 ** (esn0_db / 10.0)));
          rotated_i += sigma * rng.gauss();
          rotated_q += sigma * rng.gauss();
        end
        out_i = quantize(rotated_i);
        out_q = quantize(rotated_q);
        if (position < zero_until) begin
          out_i = 0;
          out_q = 0;
        end
        if (position < saturate_until) begin
          out_i = (rotated_i < 0.0) ? -128 : 127;
          out_q = (rotated_q < 0.0) ? -128 : 127;
        end
        if (forced_axis.exists(position)) begin
          if ((forced_axis[position] & 1) != 0) out_i = forced_value[position];
          if ((forced_axis[position] & 2) != 0) out_q = forced_value[position];
        end
        data[16*m+:8] = 8'(out_i);
        data[16*m+8+:8] = 8'(out_q);
      end
      return data;
    endfunction
  endclass

  // DEMAPPER
  // Max-log 16QAM with the true noise variance, then the codec's 5-bit LLR
  // format, clip(floor(1.75 s lambda + 0.5), -16, 15), positive for a 0 bit.
  function automatic real min_real(real a, real b);
    return (a < b) ? a : b;
  endfunction

  function automatic int llr_format(real lambda, real scale);
    real value;
    value = $floor(1.75 * scale * lambda + 0.5);
    if (value > 15.0) return 15;
    if (value < -16.0) return -16;
    return int'(value);
  endfunction

  function automatic void demap_axis(int sample, int level, real n0, real scale,
                                     output int sign_llr, output int amplitude_llr);
    real y;
    real d_pos;
    real d_neg;
    real d_inner;
    real d_outer;
    y = real'(sample) / real'(level);
    d_pos = min_real((y - 1.0) ** 2, (y - 3.0) ** 2);
    d_neg = min_real((y + 1.0) ** 2, (y + 3.0) ** 2);
    d_inner = min_real((y - 1.0) ** 2, (y + 1.0) ** 2);
    d_outer = min_real((y - 3.0) ** 2, (y + 3.0) ** 2);
    sign_llr = llr_format((d_neg - d_pos) / n0, scale);
    amplitude_llr = llr_format((d_outer - d_inner) / n0, scale);
  endfunction

  // Es is 10 in units of A, so N0 = 10 / (Es/N0).
  function automatic bit [79:0] demap_beat(bit [63:0] data, int level, real esn0_db, real scale);
    bit [79:0] lanes;
    real n0;
    int sign_llr;
    int amplitude_llr;
    n0 = 10.0 / (10.0 ** (esn0_db / 10.0));
    for (int m = 0; m < 4; m++) begin
      demap_axis(int'($signed(data[16*m+:8])), level, n0, scale, sign_llr, amplitude_llr);
      lanes[5*(4*m)+:5] = 5'(sign_llr);
      lanes[5*(4*m+1)+:5] = 5'(amplitude_llr);
      demap_axis(int'($signed(data[16*m+8+:8])), level, n0, scale, sign_llr, amplitude_llr);
      lanes[5*(4*m+2)+:5] = 5'(sign_llr);
      lanes[5*(4*m+3)+:5] = 5'(amplitude_llr);
    end
    return lanes;
  endfunction

endpackage
