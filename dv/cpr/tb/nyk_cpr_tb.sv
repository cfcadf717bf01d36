module nyk_cpr_tb;
  import nyk_tb_pkg::*;
  import nyk_cpr_tb_pkg::*;

  // DUT SIGNALS
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic [63:0] s_sym_data = '0;
  logic        s_sym_valid = 1'b0;
  logic [63:0] m_sym_data;
  logic        m_sym_valid;
  logic [ 4:0] m_sym_user;
  logic [11:0] s_axil_awaddr = '0;
  logic [ 2:0] s_axil_awprot = '0;
  logic        s_axil_awvalid = 1'b0;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [ 3:0] s_axil_wstrb = '0;
  logic        s_axil_wvalid = 1'b0;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 1'b0;
  logic [11:0] s_axil_araddr = '0;
  logic [ 2:0] s_axil_arprot = '0;
  logic        s_axil_arvalid = 1'b0;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 1'b0;
  logic        irq;

  nyk_cpr dut (
      .clk(clk),
      .rst(rst),
      .s_sym_data(s_sym_data),
      .s_sym_valid(s_sym_valid),
      .m_sym_data(m_sym_data),
      .m_sym_valid(m_sym_valid),
      .m_sym_user(m_sym_user),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq)
  );

  always #1 clk = ~clk;

  // TIME BASE
  // cycle is the number of the cycle that the coming rising edge ends,
  // zero in the first cycle of the simulation.
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // TESTBENCH STATE
  nyk_scenario     scenario;
  nyk_code         code;
  nyk_peer_tx      peer;
  nyk_cpr_line     line;
  nyk_cpr_channel  channel;
  nyk_rng          fw_rng;
  nyk_rng          gap_rng;
  string           out_dir;
  int              errors = 0;
  int              cycles_total;
  int              level;
  int              fd_in;
  int              fd_out;
  int              fd_axi;
  int              fd_line;
  int              fd_frames;
  int              fd_chan;
  bit              fw_busy = 1'b0;
  bit              setup_done = 1'b0;
  bit              finished = 1'b0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [cycle %0d]: %s", cycle, message);
  endfunction

  // LINE AND CHANNEL SETUP
  function automatic void build_line();
    string items[$];
    int frame;
    int count;
    int value;
    int frames;
    int lead;
    int insert_at[int];
    string mode;
    nyk_frame item;
    int previous_rate;

    scenario.select("peer.rate", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.rate %d %d", frame, value));
      peer.target_at[frame] = value;
    end
    scenario.select("peer.request", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.request %d %d", frame, value));
      peer.request_at[frame] = value;
    end
    scenario.select("peer.fill", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.fill %d %d %d", frame, count, value));
      for (int f = frame; f < frame + count; f++) peer.fill_at[f] = 1'(value);
    end
    scenario.select("peer.mode", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.mode %d %d %s", frame, count, mode));
      for (int f = frame; f < frame + count; f++) peer.mode_at[f] = mode;
    end
    scenario.select("line.insert", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "line.insert %d %d", frame, count));
      insert_at[frame] = count;
    end

    frames = scenario.get_int("peer.frames", 0);
    lead = scenario.get_int("line.lead", 0);
    if (lead % 2 != 0 || lead < 0) $fatal(1, "line.lead must be an even number of symbols");
    line.add_noise(lead);
    previous_rate = peer.current;
    for (int n = 0; n < frames; n++) begin
      item = peer.next_frame();
      if (item.beats.size() != frame_beats(item.rate, Lift)) fail("peer frame length");
      corrupt_header(item, peer.rng, previous_rate);
      if (insert_at.exists(n)) begin
        if (insert_at[n] % 2 != 0) $fatal(1, "line.insert must be an even number of symbols");
        line.add_noise(insert_at[n]);
      end
      line.add_frame(item);
      previous_rate = item.rate;
    end

    foreach (line.frames[f]) begin
      nyk_cpr_frame_record record;
      record = line.frames[f];
      $fdisplay(fd_frames, "%0d %0d %0d %0d %0d %0d %0d %0d %s %08h", record.index, record.start,
                record.symbols, record.rate, record.next_rate, record.countdown, record.request,
                record.fill, record.mode, record.word);
    end
  endfunction

  // Positions name a frame and a symbol offset in it, or an absolute stream
  // symbol when the frame is -1.
  int gap_before[int];
  real gap_probability;
  int gap_max;

  function automatic int resolve(int frame, int offset, string what);
    int position;
    position = line.position(frame, offset);
    if (position < 0) $fatal(1, "%s names frame %0d, which the line does not have", what, frame);
    return position;
  endfunction

  function automatic void load_channel();
    string items[$];
    int frame;
    int offset;
    int count;
    int value;
    int position;
    real amount;
    string kind;
    string polarization;

    scenario.select("chan.event", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "chan.event %d %d %s %s %f %d", frame, offset, kind, polarization,
                    amount, count));
      position = resolve(frame, offset, kind);
      channel.add_event(position, kind, polarization, amount, count);
    end
    scenario.select("chan.force", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "chan.force %d %d %s %d", frame, offset, kind, value));
      position = resolve(frame, offset, "force");
      channel.forced_axis[position] = (kind == "i") ? 1 : (kind == "q") ? 2 : 3;
      channel.forced_value[position] = value;
    end
    scenario.select("chan.gap", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "chan.gap %d %d %d", frame, offset, count));
      position = resolve(frame, offset, "gap");
      if (gap_before.exists(position / SymbolsPerBeat)) gap_before[position/SymbolsPerBeat] += count;
      else gap_before[position/SymbolsPerBeat] = count;
    end
    gap_probability = scenario.get_real("chan.gap_probability", 0.0);
    gap_max = scenario.get_int("chan.gap_max", 1);
  endfunction

  // STREAM DRIVER
  // Each call drives the inputs of one cycle. A gap holds s_sym_valid low
  // and puts random data on the bus, which the block must ignore.
  int beat_index = 0;
  int gap_left = 0;
  int gap_checked = -1;

  task automatic drive_cycle(int driven);
    bit [15:0] bits;
    if (gap_checked != beat_index) begin
      gap_checked = beat_index;
      if (gap_before.exists(beat_index)) gap_left += gap_before[beat_index];
      if (gap_probability > 0.0 && gap_rng.chance(gap_probability)) begin
        gap_left += 1 + gap_rng.below(gap_max);
      end
    end
    if (gap_left > 0) begin
      gap_left--;
      s_sym_valid <= 1'b0;
      s_sym_data  <= {gap_rng.next()};
    end else begin
      bits = line.beat(beat_index);
      s_sym_valid <= 1'b1;
      s_sym_data  <= channel.beat(beat_index, bits, driven);
      $fdisplay(fd_line, "%0d %0d %04h %.6f %.6f %.6f %.6f", driven, beat_index, bits,
                channel.beat_phase[0], channel.beat_phase[1], channel.beat_phase[2],
                channel.beat_phase[3]);
      beat_index++;
    end
  endtask

  task automatic stream_driver();
    int driven;
    driven = 0;
    drive_cycle(driven);
    forever begin
      @(posedge clk);
      driven++;
      drive_cycle(driven);
    end
  endtask

  // FIRMWARE MODEL
  task automatic axi_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                           output bit [1:0] response);
    fork
      begin
        repeat (fw_rng.below(3)) @(posedge clk);
        s_axil_awaddr  <= address;
        s_axil_awvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_awready || rst);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat (fw_rng.below(3)) @(posedge clk);
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strobe;
        s_axil_wvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_wready || rst);
        s_axil_wvalid <= 1'b0;
      end
    join
    repeat (fw_rng.below(3)) @(posedge clk);
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid || rst);
    response = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axi_read(bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
    repeat (fw_rng.below(3)) @(posedge clk);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready || rst);
    s_axil_arvalid <= 1'b0;
    repeat (fw_rng.below(3)) @(posedge clk);
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid || rst);
    data = s_axil_rdata;
    response = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  // EXACT-CYCLE ACCESSES
  // Address and data go out together in the cycle after the call with every
  // response ready high, so the handshake cycle is set by the block alone.
  // The response ready is dropped at the falling edge, because clearing it in
  // the time step in which the next access raises it again loses the raise.
  task automatic axi_write_exact(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                                 output bit [1:0] response);
    s_axil_awaddr  <= address;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobe;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready || rst);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready || rst);
        s_axil_wvalid <= 1'b0;
      end
    join
    while (!s_axil_bvalid || rst) @(posedge clk);
    response = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axi_read_exact(bit [11:0] address, output bit [31:0] data,
                                output bit [1:0] response);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_arready || rst);
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid || rst) @(posedge clk);
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // The simulator's $sscanf gives -1 when the line ends before the last
  // conversion, so the fields of a short operation are counted here.
  function automatic int field_count(string text);
    int count;
    bit in_token;
    count = 0;
    in_token = 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n") in_token = 1'b0;
      else if (!in_token) begin
        in_token = 1'b1;
        count++;
      end
    end
    return count - 1;
  endfunction

  task automatic claim_bus(int at);
    while (cycle < at || fw_busy || rst || !setup_done) @(posedge clk);
    fw_busy = 1'b1;
  endtask

  // Operations: `fw <cycle> <kind> <address> [data] [strobe or mask] [response]`
  task automatic firmware();
    string ops[$];
    string kind;
    int at;
    int address;
    int data;
    int extra;
    int expected_response;
    int fields;
    bit [31:0] read_data;
    bit [1:0] response;
    scenario.select("fw", ops);
    foreach (ops[k]) begin
      extra = 32'hFFFF_FFFF;
      expected_response = 0;
      void'($sscanf(ops[k], "fw %d %s %h %h %h %d", at, kind, address, data, extra,
                    expected_response));
      fields = field_count(ops[k]);
      claim_bus(at);
      if (kind == "write" || kind == "wx") begin
        if (kind == "write") axi_write(12'(address), data, (fields >= 5) ? 4'(extra) : 4'hF, response);
        else axi_write_exact(12'(address), data, (fields >= 5) ? 4'(extra) : 4'hF, response);
        if (fields >= 6 && response != 2'(expected_response)) begin
          fail($sformatf("write %03h answered %0d, expected %0d", address, response,
                         expected_response));
        end
      end else if (kind == "read" || kind == "rx") begin
        if (kind == "read") axi_read(12'(address), read_data, response);
        else axi_read_exact(12'(address), read_data, response);
        if (fields >= 4 && (read_data & extra) != (data & extra)) begin
          fail($sformatf("read %03h gave %08h, expected %08h under mask %08h", address,
                         read_data, data, extra));
        end
        if (fields >= 6 && response != 2'(expected_response)) begin
          fail($sformatf("read %03h answered %0d, expected %0d", address, response,
                         expected_response));
        end
      end else begin
        fail($sformatf("unknown firmware operation %s", kind));
      end
      fw_busy = 1'b0;
    end
  endtask

  // INTERRUPT SERVICE
  // Reads and clears the sticky events, then takes a counter snapshot and
  // reads every counter and STATUS, as a driver would on each interrupt.
  task automatic interrupt_service();
    bit [31:0] events;
    bit [31:0] value;
    bit [1:0] response;
    forever begin
      @(posedge clk);
      if (!irq || rst || fw_busy || !setup_done) continue;
      fw_busy = 1'b1;
      axi_read(12'h024, events, response);
      if (events != 0) axi_write(12'h024, events, 4'hF, response);
      axi_write(12'h02C, 32'h1, 4'hF, response);
      for (int k = 0; k < 8; k++) axi_read(12'(12'h100 + 4 * k), value, response);
      axi_read(12'h01C, value, response);
      fw_busy = 1'b0;
    end
  endtask

  // RESET CONTROL
  // A reset holds rst for its length. With fw.first_access the last reset
  // cycle presents a write and a read, so that both are taken in the first
  // cycle after reset.
  bit first_access;
  int first_write_address;
  int first_write_data;
  int first_read_address;

  task automatic access_after_reset();
    bit write_done;
    bit read_done;
    bit address_done;
    bit data_done;
    int waited;
    s_axil_awaddr  <= 12'(first_write_address);
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= first_write_data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    s_axil_araddr  <= 12'(first_read_address);
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    write_done = 1'b0;
    read_done = 1'b0;
    address_done = 1'b0;
    data_done = 1'b0;
    waited = 0;
    while (!(write_done && read_done) && waited < 64) begin
      @(posedge clk);
      waited++;
      if (waited == 1 && !(s_axil_awready && s_axil_wready && s_axil_arready)) begin
        fail("an AXI4-Lite ready was low in the first cycle after reset");
      end
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 1'b0;
        address_done = 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        s_axil_wvalid <= 1'b0;
        data_done = 1'b1;
      end
      if (address_done && data_done && s_axil_bvalid) begin
        s_axil_bready <= 1'b0;
        write_done = 1'b1;
      end
      if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 1'b0;
      if (!s_axil_arvalid && s_axil_rvalid) begin
        s_axil_rready <= 1'b0;
        read_done = 1'b1;
        if (first_read_address == 0 && s_axil_rdata != 32'h4E59_4B10) begin
          fail($sformatf("first-cycle read of ID gave %08h", s_axil_rdata));
        end
      end
    end
    if (!(write_done && read_done)) fail("first-cycle AXI4-Lite access not answered");
  endtask

  task automatic reset_control();
    string resets[$];
    int at;
    int length;
    scenario.select("rst", resets);
    wait (setup_done);
    fw_busy = 1'b1;
    repeat (9) @(posedge clk);
    if (first_access) access_after_reset();
    else begin
      @(posedge clk);
      rst <= 1'b0;
    end
    fw_busy = 1'b0;
    foreach (resets[k]) begin
      void'($sscanf(resets[k], "rst %d %d", at, length));
      if (length < 1) $fatal(1, "a reset needs at least one cycle");
      // Claim the bus in this time step so that no access starts with the reset.
      while (cycle < at || fw_busy) @(posedge clk);
      fw_busy = 1'b1;
      rst <= 1'b1;
      repeat (length - 1) @(posedge clk);
      if (first_access) access_after_reset();
      else begin
        @(posedge clk);
        rst <= 1'b0;
      end
      fw_busy = 1'b0;
    end
  endtask

  // TRACES
  // Each edge closes cycle `cycle`, so the values read here are the ones
  // driven and held during it.
  always @(posedge clk) begin
    if (setup_done && !finished) begin
      $fdisplay(fd_in, "%0d %0d %0d %016h", cycle, rst, s_sym_valid, s_sym_data);
      $fdisplay(fd_out, "%0d %0d %016h %02h %0d", cycle, m_sym_valid, m_sym_data, m_sym_user, irq);
    end
  end

  // AXI4-LITE TRANSFERS
  // A write is logged at its response with the cycle of its later handshake,
  // a read with the cycle of its address handshake. The lines are sorted by
  // that cycle when the trace is closed.
  int     axi_cycle[$];
  string  axi_text[$];
  int     aw_cycle = -1;
  int     w_cycle = -1;
  int     ar_cycle = -1;
  logic [11:0] aw_address;
  logic [31:0] w_data;
  logic [3:0] w_strobe;
  logic [11:0] ar_address;

  function automatic void log_transfer(int at, string text);
    int slot;
    slot = axi_cycle.size();
    while (slot > 0 && axi_cycle[slot-1] > at) slot--;
    axi_cycle.insert(slot, at);
    axi_text.insert(slot, text);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      aw_cycle <= -1;
      w_cycle <= -1;
      ar_cycle <= -1;
    end else if (setup_done) begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_cycle <= cycle;
        aw_address <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_cycle <= cycle;
        w_data <= s_axil_wdata;
        w_strobe <= s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_cycle <= cycle;
        ar_address <= s_axil_araddr;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        if (aw_cycle < 0 || w_cycle < 0) fail("write response without both handshakes");
        else begin
          log_transfer((aw_cycle > w_cycle) ? aw_cycle : w_cycle,
                       $sformatf("W %03h %08h %1h %0d", aw_address, w_data, w_strobe,
                                 s_axil_bresp));
        end
        aw_cycle <= -1;
        w_cycle <= -1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (ar_cycle < 0) fail("read response without an address handshake");
        else log_transfer(ar_cycle, $sformatf("R %03h %08h %0d", ar_address, s_axil_rdata,
                                              s_axil_rresp));
        ar_cycle <= -1;
      end
    end
  end

  // UNKNOWN START
  // From unknown values the registered outputs are known only after the
  // first edge of reset, so that edge is not checked.
`ifdef NYK_TB_UNKNOWN_START
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;
`else
  bit clocked = 1'b1;
`endif

  // LATENCY AND THROUGHPUT
  // m_sym_valid in cycle c is s_sym_valid of cycle c - 64 when rst was low
  // in every cycle from c - 64 to c, and an invalid beat is all zero.
  bit valid_history[$];
  int reset_age = 0;

  always @(posedge clk) begin
    bit expected;
    if (setup_done && !finished && clocked) begin
      if (rst) reset_age <= 0;
      else reset_age <= reset_age + 1;
      valid_history.push_back(s_sym_valid && !rst);
      expected = 1'b0;
      if (valid_history.size() > Latency) begin
        expected = valid_history.pop_front() && !rst && reset_age >= Latency;
      end
      if (m_sym_valid !== expected) begin
        fail($sformatf("m_sym_valid is %0b, expected %0b", m_sym_valid, expected));
      end
      if (!m_sym_valid && (m_sym_data !== '0 || m_sym_user !== '0)) begin
        fail("an invalid output beat carries data or sideband");
      end
    end
  end

  // PROTOCOL ASSERTIONS
  property p_ready_low_in_reset;
    @(posedge clk) clocked && rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset)
  else fail("an AXI4-Lite ready is high while rst is high");

  property p_valid_low_in_reset;
    @(posedge clk) clocked && rst |-> !m_sym_valid && !s_axil_bvalid && !s_axil_rvalid && !irq;
  endproperty
  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset)
  else fail("a valid output or irq is high while rst is high");

  property p_no_unknown;
    @(posedge clk) setup_done && !rst |->
        !$isunknown({m_sym_valid, m_sym_user, m_sym_data, s_axil_awready, s_axil_wready,
                     s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq});
  endproperty
  a_no_unknown :
  assert property (p_no_unknown)
  else fail("unknown value on an output");

`ifdef NYK_TB_UNKNOWN_START
  property p_no_unknown_response;
    @(posedge clk) setup_done && !rst |->
        (!s_axil_rvalid || !$isunknown({s_axil_rdata, s_axil_rresp})) &&
        (!s_axil_bvalid || !$isunknown(s_axil_bresp));
  endproperty
  a_no_unknown_response :
  assert property (p_no_unknown_response)
  else fail("unknown value on an AXI4-Lite response");
`endif

  property p_bvalid_hold;
    @(posedge clk) disable iff (rst)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp);
  endproperty
  a_bvalid_hold :
  assert property (p_bvalid_hold)
  else fail("bvalid or bresp changed before bready");

  property p_rvalid_hold;
    @(posedge clk) disable iff (rst)
        s_axil_rvalid && !s_axil_rready |=>
        s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp);
  endproperty
  a_rvalid_hold :
  assert property (p_rvalid_hold)
  else fail("rvalid, rdata or rresp changed before rready");

  // WATCHDOG
  int axi_wait = 0;
  always @(posedge clk) begin
    if (!rst && (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axil_bready ||
                 s_axil_rready) && !s_axil_bvalid && !s_axil_rvalid) begin
      axi_wait <= axi_wait + 1;
    end else begin
      axi_wait <= 0;
    end
    if (axi_wait == 256) fail("AXI4-Lite access not answered in 256 cycles");
  end

  // SETUP
  initial begin
    string scenario_path;
    string table_path;
    int seed;
    scenario = new;
    if (!$value$plusargs("scenario=%s", scenario_path)) scenario_path = "scenario.txt";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!scenario.load(scenario_path)) $fatal(1, "cannot read scenario %s", scenario_path);
    seed = scenario.get_int("seed", 1);
    cycles_total = scenario.get_int("cycles", 20000);
    level = scenario.get_int("level", 32);

    fd_in = $fopen({out_dir, "/cpr_in.trc"}, "w");
    fd_out = $fopen({out_dir, "/cpr_out.trc"}, "w");
    fd_axi = $fopen({out_dir, "/cpr_axi.trc"}, "w");
    fd_line = $fopen({out_dir, "/cpr_line.trc"}, "w");
    fd_frames = $fopen({out_dir, "/cpr_frames.trc"}, "w");
    fd_chan = $fopen({out_dir, "/cpr_chan.trc"}, "w");

    table_path = scenario.get_string("code_table", "code_table.txt");
    code = new(Lift);
    if (!code.load(table_path)) $fatal(1, "cannot load code table %s", table_path);
    peer = new(code, longint'(seed) * 11 + 1);
    line = new(longint'(seed) * 11 + 2);
    channel = new(longint'(seed) * 11 + 3, level);
    fw_rng = new(longint'(seed) * 11 + 4);
    gap_rng = new(longint'(seed) * 11 + 5);
    channel.fd_log = fd_chan;
    peer.fill_probability = scenario.get_real("peer.fill_probability", 0.0);
    peer.start_rate(scenario.get_int("peer.start_rate", 8));
    peer.request = scenario.get_int("peer.start_request", 8);
    peer.fill_sequence = scenario.get_int("peer.fill_sequence", 1) != 0;
    first_access = scenario.get_int("fw.first_access", 0) != 0;
    first_write_address = scenario.get_int("fw.first_write_address", 'h028);
    first_write_data = scenario.get_int("fw.first_write_data", 'hF);
    first_read_address = scenario.get_int("fw.first_read_address", 0);
    s_axil_awprot = 3'(scenario.get_int("fw.prot", 0));
    s_axil_arprot = 3'(scenario.get_int("fw.prot", 0) >> 3);
    build_line();
    load_channel();

    fork
      stream_driver();
      reset_control();
      firmware();
    join_none
    if (scenario.get_int("fw.irq_service", 0) != 0) begin
      fork
        interrupt_service();
      join_none
    end
    setup_done = 1'b1;

    while (cycle < cycles_total) @(posedge clk);
    finished = 1'b1;
    foreach (axi_cycle[k]) $fdisplay(fd_axi, "%0d %s", axi_cycle[k], axi_text[k]);
    $fclose(fd_in);
    $fclose(fd_out);
    $fclose(fd_axi);
    $fclose(fd_line);
    $fclose(fd_frames);
    $fclose(fd_chan);
    $display("TB_RESULT errors=%0d cycles=%0d beats=%0d", errors, cycle, beat_index);
    if (errors != 0) $fatal(1, "testbench found %0d errors", errors);
    $finish;
  end

endmodule
