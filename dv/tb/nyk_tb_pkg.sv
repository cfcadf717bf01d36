package nyk_tb_pkg;

  // CODE AND FRAME CONSTANTS
  localparam int BaseRows = 12;
  localparam int BaseCols = 36;
  localparam int InfoCols = 24;
  localparam int CoreRows = 4;
  localparam int CoreCols = 28;
  localparam int ExtMax = 8;
  localparam int HeaderBits = 128;
  localparam int AmplitudeCols = 14;
  localparam int CoreParityMax = 4 * 256;
  localparam bit [63:0] AlignWord = 64'h4333_BB86_82D8_31EA;

  function automatic int frame_period(int rate);
    return 456 + 16 * rate;
  endfunction

  function automatic int release_latency(int rate);
    return 2 * frame_period(rate) + 128;
  endfunction

  function automatic int frame_beats(int rate, int lift);
    return 8 + (CoreCols + rate) * lift / 16;
  endfunction

  function automatic int info_beats(int lift);
    return InfoCols * lift / 64;
  endfunction

  // CONTROL WORD
  function automatic bit [15:0] crc16(bit [15:0] payload);
    bit [15:0] crc = 16'hFFFF;
    bit feedback;
    for (int j = 0; j < 16; j++) begin
      feedback = payload[j] ^ crc[15];
      crc = crc << 1;
      if (feedback) crc ^= 16'h1021;
    end
    return crc ^ 16'h5A5A;
  endfunction

  function automatic bit [31:0] control_word(int current, int next_rate, int countdown, int request);
    bit [15:0] payload;
    payload = {2'b00, 4'(request), 2'(countdown), 4'(next_rate), 4'(current)};
    return {crc16(payload), payload};
  endfunction

  // RANDOM SOURCE
  // Each agent owns one generator so that its stream does not depend on
  // the order in which the simulator runs the processes.
  class nyk_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'd2685821657736338717;
    endfunction

    function int below(int limit);
      longint unsigned value;
      if (limit <= 0) return 0;
      value = next() >> 33;
      return int'(value % longint'(limit));
    endfunction

    function real uniform();
      longint unsigned value;
      value = next() >> 11;
      return (real'(value) + 0.5) / 9007199254740992.0;
    endfunction

    // Information columns 0..13 in blocks of Z/2 bits with exactly weight
    // ones each, the other columns uniform.
    function void shaped_info(int lift, int weight, ref bit info[]);
      int length;
      int order[];
      int pick;
      int swap;
      length = lift / 2;
      order = new[length];
      foreach (info[k]) info[k] = 1'b0;
      for (int base = 0; base < AmplitudeCols * lift; base += length) begin
        foreach (order[k]) order[k] = k;
        for (int k = 0; k < weight; k++) begin
          pick = k + below(length - k);
          swap = order[k];
          order[k] = order[pick];
          order[pick] = swap;
          info[base+order[k]] = 1'b1;
        end
      end
      for (int k = AmplitudeCols * lift; k < InfoCols * lift; k++) info[k] = 1'(next() >> 63);
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // SCENARIO
  // One directive a line: a key followed by its values.
  class nyk_scenario;
    string keys[$];
    string lines[$];

    function bit load(string path);
      int fd;
      string line;
      string key;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while (!$feof(fd)) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        key = "";
        void'($sscanf(line, "%s", key));
        if (key.len() == 0) continue;
        keys.push_back(key);
        lines.push_back(line);
      end
      $fclose(fd);
      return 1;
    endfunction

    function bit has(string key);
      foreach (keys[i]) if (keys[i] == key) return 1;
      return 0;
    endfunction

    function int get_int(string key, int fallback);
      string name;
      int value;
      foreach (keys[i]) begin
        if (keys[i] == key) begin
          if ($sscanf(lines[i], "%s %d", name, value) == 2) return value;
        end
      end
      return fallback;
    endfunction

    function real get_real(string key, real fallback);
      string name;
      real value;
      foreach (keys[i]) begin
        if (keys[i] == key) begin
          if ($sscanf(lines[i], "%s %f", name, value) == 2) return value;
        end
      end
      return fallback;
    endfunction

    function string get_string(string key, string fallback);
      string name;
      string value;
      foreach (keys[i]) begin
        if (keys[i] == key) begin
          if ($sscanf(lines[i], "%s %s", name, value) == 2) return value;
        end
      end
      return fallback;
    endfunction

    function void select(string key, ref string found[$]);
      found.delete();
      foreach (keys[i]) if (keys[i] == key) found.push_back(lines[i]);
    endfunction
  endclass

  // CODE TABLE AND ENCODER
  // The core parity comes from the inverse of the 4Z x 4Z parity block,
  // computed once, so the encoder does not depend on the dual-diagonal
  // structure being what the table promises.
  class nyk_code;
    int lift;
    int shift[BaseRows][BaseCols];
    bit [CoreParityMax-1:0] core_matrix[CoreParityMax];
    bit [CoreParityMax-1:0] core_inverse[CoreParityMax];
    bit ready;

    function new(int lift_size);
      lift = lift_size;
      foreach (shift[r, c]) shift[r][c] = -1;
      ready = 0;
    endfunction

    function bit load(string path);
      int fd;
      int row;
      int column;
      int value;
      int count;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("ERROR: code table %s not found", path);
        return 0;
      end
      count = 0;
      while (!$feof(fd)) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d %d", row, column, value) == 3) begin
          shift[row][column] = value % lift;
          count++;
        end
      end
      $fclose(fd);
      if (count == 0) begin
        $display("ERROR: code table %s is empty", path);
        return 0;
      end
      ready = build_inverse();
      return ready;
    endfunction

    function bit build_inverse();
      int size;
      int pivot;
      bit [CoreParityMax-1:0] swap;
      size = CoreRows * lift;
      for (int i = 0; i < size; i++) begin
        core_matrix[i] = '0;
        core_inverse[i] = '0;
        core_inverse[i][i] = 1'b1;
      end
      for (int r = 0; r < CoreRows; r++) begin
        for (int c = InfoCols; c < CoreCols; c++) begin
          if (shift[r][c] < 0) continue;
          for (int i = 0; i < lift; i++) begin
            core_matrix[r*lift+i][(c-InfoCols)*lift+(i+shift[r][c])%lift] ^= 1'b1;
          end
        end
      end

      // Gauss-Jordan elimination over GF(2)
      for (int column = 0; column < size; column++) begin
        pivot = -1;
        for (int r = column; r < size; r++) begin
          if (core_matrix[r][column]) begin
            pivot = r;
            break;
          end
        end
        if (pivot < 0) begin
          $display("ERROR: core parity block is singular at column %0d", column);
          return 0;
        end
        if (pivot != column) begin
          swap = core_matrix[pivot];
          core_matrix[pivot] = core_matrix[column];
          core_matrix[column] = swap;
          swap = core_inverse[pivot];
          core_inverse[pivot] = core_inverse[column];
          core_inverse[column] = swap;
        end
        for (int r = 0; r < size; r++) begin
          if (r != column && core_matrix[r][column]) begin
            core_matrix[r] ^= core_matrix[column];
            core_inverse[r] ^= core_inverse[column];
          end
        end
      end
      return 1;
    endfunction

    function void encode(const ref bit info[], ref bit codeword[]);
      bit [CoreParityMax-1:0] syndrome;
      bit sum;
      int own;
      codeword = new[BaseCols * lift];
      foreach (codeword[k]) codeword[k] = 1'b0;
      for (int k = 0; k < InfoCols * lift; k++) codeword[k] = info[k];

      // CORE PARITY
      syndrome = '0;
      for (int r = 0; r < CoreRows; r++) begin
        for (int c = 0; c < InfoCols; c++) begin
          if (shift[r][c] < 0) continue;
          for (int i = 0; i < lift; i++) begin
            syndrome[r*lift+i] ^= codeword[c*lift+(i+shift[r][c])%lift];
          end
        end
      end
      for (int k = 0; k < CoreRows * lift; k++) begin
        codeword[InfoCols*lift+k] = ^(core_inverse[k] & syndrome);
      end

      // EXTENSION PARITY
      for (int j = 0; j < ExtMax; j++) begin
        own = CoreCols + j;
        for (int i = 0; i < lift; i++) begin
          sum = 1'b0;
          for (int c = 0; c < BaseCols; c++) begin
            if (c == own || shift[CoreRows+j][c] < 0) continue;
            if (c > own) $display("ERROR: extension row %0d uses later column %0d", CoreRows + j, c);
            sum ^= codeword[c*lift+(i+shift[CoreRows+j][c])%lift];
          end
          codeword[own*lift+(i+shift[CoreRows+j][own])%lift] = sum;
        end
      end
    endfunction

    function int syndrome_weight(const ref bit codeword[], int rate);
      int weight;
      bit sum;
      weight = 0;
      for (int r = 0; r < CoreRows + rate; r++) begin
        for (int i = 0; i < lift; i++) begin
          sum = 1'b0;
          for (int c = 0; c < CoreCols + rate; c++) begin
            if (shift[r][c] >= 0) sum ^= codeword[c*lift+(i+shift[r][c])%lift];
          end
          weight += int'(sum);
        end
      end
      return weight;
    endfunction
  endclass

  // LINE FRAME
  class nyk_frame;
    int index;
    int rate;
    int next_rate;
    int countdown;
    int request;
    bit fill;
    bit shaped;
    bit [31:0] word;
    string mode;
    bit info[];
    bit line[];
    bit [15:0] beats[$];
  endclass

  // SHAPED LINE ORDER
  // Codeword bit sent at payload position n of a shaped data frame, and
  // whether that position is an unscrambled amplitude lane.
  function automatic int shaped_source(int n, int lift, output bit amplitude);
    int beat;
    int lane;
    amplitude = 1'b0;
    if (n >= CoreCols * lift) return n;
    beat = n / 16;
    lane = n % 16;
    amplitude = lane[0];
    return (lane[0] ? 0 : AmplitudeCols * lift) + 8 * beat + lane / 2;
  endfunction

  function automatic void build_line(nyk_code code, nyk_frame frame);
    bit codeword[];
    bit [14:0] state;
    bit pn;
    bit amplitude;
    bit shaped;
    int code_bits;
    int source;
    code_bits = (CoreCols + frame.rate) * code.lift;
    shaped = frame.shaped && !frame.fill;
    code.encode(frame.info, codeword);
    frame.line = new[HeaderBits + code_bits];
    for (int j = 0; j < 64; j++) frame.line[j] = AlignWord[j] ^ frame.fill;
    for (int j = 0; j < 32; j++) begin
      frame.line[64+j] = frame.word[j];
      frame.line[96+j] = frame.word[j];
    end

    // SCRAMBLER
    state = 15'h7FFF;
    for (int n = 0; n < code_bits; n++) begin
      pn = state[14] ^ state[13];
      state = {state[13:0], pn};
      source = n;
      amplitude = 1'b0;
      if (shaped) source = shaped_source(n, code.lift, amplitude);
      frame.line[HeaderBits+n] = codeword[source] ^ (pn & !amplitude);
    end

    frame.beats.delete();
    for (int k = 0; k < frame.line.size() / 16; k++) begin
      bit [15:0] beat;
      for (int i = 0; i < 16; i++) beat[i] = frame.line[16*k+i];
      frame.beats.push_back(beat);
    end
  endfunction

  // PEER TRANSMITTER
  // Rate policy: forced targets by frame number, with the announcement and
  // countdown of the line protocol. The request is scripted the same way.
  class nyk_peer_tx;
    nyk_code code;
    nyk_rng rng;
    int lift;
    int current;
    int next_rate;
    int countdown;
    bit pending;
    int target;
    int request;
    real fill_probability;
    int frame_count;
    int target_at[int];
    int request_at[int];
    bit fill_at[int];
    string mode_at[int];
    bit fill_sequence;
    bit [22:0] fill_state;
    int shape_weight;
    bit shaped;
    bit shaped_at[int];

    function new(nyk_code table_code, longint unsigned seed);
      code = table_code;
      lift = code.lift;
      rng = new(seed);
      current = 8;
      next_rate = 8;
      countdown = 0;
      pending = 0;
      target = 8;
      request = 8;
      fill_probability = 0.0;
      frame_count = 0;
      fill_sequence = 1'b0;
      fill_state = 23'h7F_FFFF;
      shape_weight = 0;
      shaped = 1'b0;
    endfunction

    // FILL SEQUENCE
    // x^23 + x^18 + 1 from all ones, running on from one fill frame to the next
    function void next_fill(ref bit info[]);
      bit q;
      foreach (info[k]) begin
        q = fill_state[22] ^ fill_state[17];
        fill_state = {fill_state[21:0], q};
        info[k] = q;
      end
    endfunction

    function void start_rate(int rate);
      current = rate;
      next_rate = rate;
      target = rate;
    endfunction

    function nyk_frame next_frame();
      nyk_frame frame;
      frame = new;
      frame.index = frame_count;
      if (target_at.exists(frame_count)) target = target_at[frame_count];
      if (request_at.exists(frame_count)) request = request_at[frame_count];

      // RATE POLICY
      if (pending) begin
        if (countdown == 0) begin
          current = next_rate;
          pending = 0;
        end else begin
          countdown--;
        end
      end
      if (!pending && target != current) begin
        next_rate = target;
        countdown = 3;
        pending = 1;
      end
      if (!pending) begin
        next_rate = current;
        countdown = 0;
      end

      frame.rate = current;
      frame.next_rate = next_rate;
      frame.countdown = countdown;
      frame.request = request;
      frame.word = control_word(current, next_rate, countdown, request);
      if (fill_at.exists(frame_count)) frame.fill = fill_at[frame_count];
      else frame.fill = rng.chance(fill_probability);
      frame.mode = mode_at.exists(frame_count) ? mode_at[frame_count] : "normal";
      if (shaped_at.exists(frame_count)) shaped = shaped_at[frame_count];
      frame.shaped = shaped && !frame.fill;

      frame.info = new[InfoCols * lift];
      if (!frame.fill && shape_weight > 0) rng.shaped_info(lift, shape_weight, frame.info);
      else foreach (frame.info[k]) frame.info[k] = frame.fill ? 1'b0 : 1'(rng.next() >> 63);
      if (frame.fill && fill_sequence) next_fill(frame.info);
      build_line(code, frame);
      frame_count++;
      return frame;
    endfunction
  endclass

  // CHANNEL AND DEMAPPER
  // 16QAM with I = (1 - 2b0)(1 + 2b1), Q = (1 - 2b2)(1 + 2b3), unit
  // average energy, and a max-log demapper whose output is multiplied by
  // the nominal gain and the scale error before 5-bit saturation.
  class nyk_channel;
    nyk_rng rng;
    real gain;
    real scale;
    real esn0_db;
    bit clean;

    function new(longint unsigned seed);
      rng = new(seed);
      gain = 1.0;
      scale = 1.0;
      esn0_db = 20.0;
      clean = 0;
    endfunction

    static function int saturate(real value);
      if (value >= 15.0) return 15;
      if (value <= -16.0) return -16;
      return int'($floor(value + 0.5));
    endfunction

    function void demap_axis(bit sign_bit, bit amplitude_bit, real sigma, real n0,
                             output int sign_llr, output int amplitude_llr);
      real level;
      real received;
      real d_pos;
      real d_neg;
      real d_inner;
      real d_outer;
      real unit;
      unit = 1.0 / $sqrt(10.0);
      level = (sign_bit ? -1.0 : 1.0) * (amplitude_bit ? 3.0 : 1.0) * unit;
      received = level + (clean ? 0.0 : sigma * rng.gauss());
      d_pos = min2((received - unit) ** 2, (received - 3.0 * unit) ** 2);
      d_neg = min2((received + unit) ** 2, (received + 3.0 * unit) ** 2);
      d_inner = min2((received - unit) ** 2, (received + unit) ** 2);
      d_outer = min2((received - 3.0 * unit) ** 2, (received + 3.0 * unit) ** 2);
      sign_llr = saturate(gain * scale * (d_neg - d_pos) / n0);
      amplitude_llr = saturate(gain * scale * (d_outer - d_inner) / n0);
    endfunction

    static function real min2(real a, real b);
      return (a < b) ? a : b;
    endfunction

    function void beat(bit [15:0] bits, output int lanes[16]);
      real n0;
      real sigma;
      n0 = 1.0 / (10.0 ** (esn0_db / 10.0));
      sigma = $sqrt(n0 / 2.0);
      for (int m = 0; m < 4; m++) begin
        demap_axis(bits[4*m], bits[4*m+1], sigma, n0, lanes[4*m], lanes[4*m+1]);
        demap_axis(bits[4*m+2], bits[4*m+3], sigma, n0, lanes[4*m+2], lanes[4*m+3]);
      end
    endfunction
  endclass

  // INFORMATION SOURCE
  class nyk_info_beat;
    bit [63:0] data;
    bit last;
    bit user;
  endclass

  class nyk_info_source;
    nyk_rng rng;
    int lift;
    int shape_weight;
    nyk_info_beat beats[$];
    int first_beat[$];  // index in beats of each frame's first beat

    function new(int lift_size, longint unsigned seed);
      lift = lift_size;
      rng = new(seed);
      shape_weight = 0;
    endfunction

    // error: "none", "early" (tlast on beat `position`), "missing" (no tlast),
    // "cut" (the source stops after `position` beats without tlast)
    function void add_frame(string error, int position);
      nyk_info_beat item;
      int count;
      bit info[];
      count = info_beats(lift);
      if (error == "early") count = position + 1;
      if (error == "cut") count = position;
      first_beat.push_back(beats.size());
      if (shape_weight > 0) begin
        info = new[InfoCols * lift];
        rng.shaped_info(lift, shape_weight, info);
      end
      for (int k = 0; k < count; k++) begin
        item = new;
        if (shape_weight > 0) begin
          for (int j = 0; j < 64; j++) item.data[j] = info[(64*k+j)%(InfoCols*lift)];
        end else begin
          item.data = rng.next();
        end
        item.last = (k == count - 1) && (error != "missing") && (error != "cut");
        beats.push_back(item);
      end
    endfunction

    // Start mark on beat `beat` of frame `frame`, counted as the source sends them
    function bit mark(int frame, int beat);
      int index;
      if (frame < 0 || frame >= first_beat.size()) return 1'b0;
      index = first_beat[frame] + beat;
      if (beat < 0 || index >= beats.size()) return 1'b0;
      if (frame + 1 < first_beat.size() && index >= first_beat[frame+1]) return 1'b0;
      beats[index].user = 1'b1;
      return 1'b1;
    endfunction
  endclass

endpackage
