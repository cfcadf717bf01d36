module nyk_dm_tb #(
    parameter int LIFT = 256
);
  import nyk_tb_pkg::*;

  localparam int InfoBeats = 24 * LIFT / 64;

  // DUT SIGNALS
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic [63:0] s_data_tdata = '0;
  logic        s_data_tvalid = 1'b0;
  logic        s_data_tready;
  logic [63:0] m_info_tdata;
  logic        m_info_tvalid;
  logic        m_info_tready;
  logic        m_info_tlast;
  logic        m_info_tuser;
  logic [63:0] s_info_tdata;
  logic        s_info_tvalid;
  logic        s_info_tlast;
  logic [ 8:0] s_info_tuser;
  logic [63:0] m_data_tdata;
  logic        m_data_tvalid;
  logic        m_data_tlast;
  logic [14:0] m_data_tuser;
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

  nyk_dm #(
      .LIFT(LIFT)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_data_tdata(s_data_tdata),
      .s_data_tvalid(s_data_tvalid),
      .s_data_tready(s_data_tready),
      .m_info_tdata(m_info_tdata),
      .m_info_tvalid(m_info_tvalid),
      .m_info_tready(m_info_tready),
      .m_info_tlast(m_info_tlast),
      .m_info_tuser(m_info_tuser),
      .s_info_tdata(s_info_tdata),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tlast(s_info_tlast),
      .s_info_tuser(s_info_tuser),
      .m_data_tdata(m_data_tdata),
      .m_data_tvalid(m_data_tvalid),
      .m_data_tlast(m_data_tlast),
      .m_data_tuser(m_data_tuser),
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
  // cycle is the number of the cycle that the coming rising edge ends, zero
  // in the first cycle of the simulation.
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // TESTBENCH STATE
  nyk_scenario scenario;
  nyk_rng      client_rng;
  nyk_rng      ready_rng;
  nyk_rng      fw_rng;
  nyk_rng      idle_rng;
  string       out_dir;
  int          errors = 0;
  int          cycles_total;
  int          fd_in;
  int          fd_out;
  int          fd_axi;
  bit          fw_busy = 1'b0;
  bit          setup_done = 1'b0;
  bit          finished = 1'b0;
  bit          in_frame = 1'b0;  // m_info frame offered and not yet ended
  int          frame_beats_seen = 0;  // its beats taken so far

  function automatic void fail(string message);
    errors++;
    $display("ERROR [cycle %0d]: %s", cycle, message);
  endfunction

  function automatic bit inside_window(const ref int starts[$], const ref int ends[$], int at);
    foreach (starts[k]) if (at >= starts[k] && at < ends[k]) return 1'b1;
    return 1'b0;
  endfunction

  // CLIENT SOURCE
  // Data is random, all zero, all one or read from a file, then random. The source holds a beat until it is
  // taken, and between beats it idles in the scripted windows and at random.
  string     client_data;
  real       client_gap;
  int        client_idle_start[$];
  int        client_idle_end[$];
  longint    client_beats = 0;
  bit [63:0] client_file_words[$];

  function automatic bit [63:0] client_word();
    if (client_data == "zero") return '0;
    if (client_data == "one") return '1;
    if (client_data == "file" && client_file_words.size() > 0) return client_file_words.pop_front();
    return client_rng.next();
  endfunction

  function automatic void load_client(string path);
    int fd;
    string line;
    bit [63:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read client data %s", path);
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if ($sscanf(line, "%h", word) == 1) client_file_words.push_back(word);
    end
    $fclose(fd);
  endfunction

  task automatic client_step(int next);
    if (s_data_tvalid && s_data_tready && !rst) client_beats++;
    if (s_data_tvalid && !(s_data_tready && !rst)) return;
    if (inside_window(client_idle_start, client_idle_end, next) || client_rng.chance(client_gap))
    begin
      s_data_tvalid <= 1'b0;
      s_data_tdata  <= idle_rng.next();
    end else begin
      s_data_tvalid <= 1'b1;
      s_data_tdata  <= client_word();
    end
  endtask

`ifndef NYK_DM_SYSTEM
  // CODEC STAND-IN
  // m_info_tready follows a probability and scripted low windows. The
  // receive bursts come from the schedule written by the case generator, one
  // line a beat: cycle, data, tlast and tuser. Between beats the data lines
  // carry noise that the block must ignore.
  real       ready_probability;
  int        ready_low_start[$];
  int        ready_low_end[$];
  int        info_cycle[$];
  bit [63:0] info_data[$];
  bit        info_last[$];
  bit [ 8:0] info_user[$];
  int        info_next = 0;
  logic [63:0] info_tdata_reg = '0;
  logic        info_tvalid_reg = 1'b0;
  logic        info_tlast_reg = 1'b0;
  logic [ 8:0] info_tuser_reg = '0;
  logic        ready_reg = 1'b0;

  assign s_info_tdata  = info_tdata_reg;
  assign s_info_tvalid = info_tvalid_reg;
  assign s_info_tlast  = info_tlast_reg;
  assign s_info_tuser  = info_tuser_reg;
  assign m_info_tready = ready_reg;

  function automatic void load_info(string path);
    int fd;
    string line;
    int at;
    bit [63:0] data;
    int last;
    int user;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read receive schedule %s", path);
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if ($sscanf(line, "%d %h %d %h", at, data, last, user) != 4) continue;
      if (info_cycle.size() > 0 && at <= info_cycle[info_cycle.size()-1]) begin
        $fatal(1, "receive schedule is not in cycle order at %0d", at);
      end
      info_cycle.push_back(at);
      info_data.push_back(data);
      info_last.push_back(1'(last));
      info_user.push_back(9'(user));
    end
    $fclose(fd);
  endfunction

  task automatic codec_step(int next);
    ready_reg <= !inside_window(ready_low_start, ready_low_end, next) &&
        ready_rng.chance(ready_probability);
    if (info_next < info_cycle.size() && info_cycle[info_next] == next) begin
      info_tvalid_reg <= 1'b1;
      info_tdata_reg  <= info_data[info_next];
      info_tlast_reg  <= info_last[info_next];
      info_tuser_reg  <= info_user[info_next];
      info_next++;
    end else begin
      info_tvalid_reg <= 1'b0;
      info_tdata_reg  <= idle_rng.next();
      info_tlast_reg  <= 1'(idle_rng.below(2));
      info_tuser_reg  <= 9'(idle_rng.next());
    end
  endtask
`else
  // CODEC
  // In the system bench the codec and its line close both directions.
  nyk_dm_system_tb #(
      .LIFT(LIFT)
  ) system (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .dm_info_tdata(m_info_tdata),
      .dm_info_tvalid(m_info_tvalid),
      .dm_info_tlast(m_info_tlast),
      .dm_info_tuser(m_info_tuser),
      .dm_info_tready(m_info_tready),
      .codec_info_tdata(s_info_tdata),
      .codec_info_tvalid(s_info_tvalid),
      .codec_info_tlast(s_info_tlast),
      .codec_info_tuser(s_info_tuser)
  );

  task automatic codec_step(int next);
  endtask
`endif

  // STIMULUS
  // Each edge drives the inputs of the cycle that it begins.
  always @(posedge clk) begin
    if (setup_done) begin
      client_step(cycle + 1);
      codec_step(cycle + 1);
    end
  end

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

  // Exact accesses put address and data out in the cycle after the call with
  // the response ready high, so the handshake cycle is set by the block.
  // The ready is dropped at the falling edge, because clearing it in the time
  // step in which the next access raises it again would lose the raise.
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

  // The simulator's $sscanf gives -1 when a line ends before the last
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

  // Operations: `fw <cycle> <kind> <address> [data] [strobe or mask] [response]`,
  // kind write, wx (exact write), read or rx (exact read).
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
      while (cycle < at || fw_busy || rst || !setup_done) @(posedge clk);
      fw_busy = 1'b1;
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

  // RESET CONTROL
  // With fw.first_access the last reset cycle presents a write and a read,
  // so that both are taken in the first cycle after reset.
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
      end
    end
    if (!(write_done && read_done)) fail("first-cycle AXI4-Lite access not answered");
  endtask

  // A reset line `rst <cycle> <length> [beats]` with beats waits from its
  // cycle on until that many beats of a frame on m_info have been taken, so
  // that the reset cuts the frame on its way to the codec.
  task automatic reset_control();
    string resets[$];
    int at;
    int length;
    int info_beats;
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
      info_beats = 0;
      if (field_count(resets[k]) >= 3) begin
        void'($sscanf(resets[k], "rst %d %d %d", at, length, info_beats));
      end else begin
        void'($sscanf(resets[k], "rst %d %d", at, length));
      end
      if (length < 1) $fatal(1, "a reset needs at least one cycle");
      if (info_beats >= InfoBeats - 1) $fatal(1, "a reset inside a frame needs fewer beats");
      // Claim the bus in this time step so that no access starts with the reset.
      while (cycle + 1 < at || fw_busy || (info_beats > 0 && frame_beats_seen < info_beats)) begin
        @(posedge clk);
      end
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
      $fdisplay(fd_in, "%0d %0d %0d %016h %0d %0d %0d %03h %016h", cycle, rst, s_data_tvalid,
                s_data_tdata, m_info_tready, s_info_tvalid, s_info_tlast, s_info_tuser,
                s_info_tdata);
      $fdisplay(fd_out, "%0d %0d %0d %0d %0d %016h %0d %0d %04h %016h %0d", cycle, s_data_tready,
                m_info_tvalid, m_info_tlast, m_info_tuser, m_info_tdata, m_data_tvalid,
                m_data_tlast, m_data_tuser, m_data_tdata, irq);
    end
  end

  // AXI4-LITE TRANSFERS
  // A write is logged at its response with the cycle of its later handshake,
  // a read with the cycle of its address handshake. The lines are sorted by
  // that cycle when the trace is closed.
  int          axi_cycle[$];
  string       axi_text[$];
  int          aw_cycle = -1;
  int          w_cycle = -1;
  int          ar_cycle = -1;
  logic [11:0] aw_address;
  logic [31:0] w_data;
  logic [ 3:0] w_strobe;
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
      w_cycle  <= -1;
      ar_cycle <= -1;
    end else if (setup_done) begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_cycle   <= cycle;
        aw_address <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_cycle  <= cycle;
        w_data   <= s_axil_wdata;
        w_strobe <= s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_cycle   <= cycle;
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
        w_cycle  <= -1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (ar_cycle < 0) fail("read response without an address handshake");
        else begin
          log_transfer(ar_cycle, $sformatf("R %03h %08h %0d", ar_address, s_axil_rdata,
                                           s_axil_rresp));
        end
        ar_cycle <= -1;
      end
    end
  end

  // PROTOCOL ASSERTIONS
  property p_ready_low_in_reset;
    @(posedge clk) rst |->
        !s_data_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset)
  else fail("a ready is high while rst is high");

  property p_valid_low_in_reset;
    @(posedge clk) rst |->
        !m_info_tvalid && !m_data_tvalid && !s_axil_bvalid && !s_axil_rvalid && !irq;
  endproperty
  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset)
  else fail("a valid output or irq is high while rst is high");

  property p_no_unknown;
    @(posedge clk) setup_done && !rst |->
        !$isunknown({s_data_tready, m_info_tvalid, m_data_tvalid, s_axil_awready,
                     s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq});
  endproperty
  a_no_unknown :
  assert property (p_no_unknown)
  else fail("unknown value on a control output");

  property p_data_idle_zero;
    @(posedge clk) setup_done && !rst && !m_data_tvalid |->
        m_data_tdata == '0 && !m_data_tlast && m_data_tuser == '0;
  endproperty
  a_data_idle_zero :
  assert property (p_data_idle_zero)
  else fail("m_data carries data, tlast or tuser while m_data_tvalid is low");

  property p_info_hold;
    @(posedge clk) disable iff (rst)
        m_info_tvalid && !m_info_tready |=>
        m_info_tvalid && $stable(m_info_tdata) && $stable(m_info_tlast) && $stable(m_info_tuser);
  endproperty
  a_info_hold :
  assert property (p_info_hold)
  else fail("m_info_tvalid, tdata, tlast or tuser changed before the beat was taken");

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

  // Within a frame m_info_tvalid stays high until the last beat is taken,
  // and m_info_tuser marks the first beat alone.
  always @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      frame_beats_seen <= 0;
    end else if (setup_done && !finished) begin
      if (in_frame && !m_info_tvalid) fail("m_info_tvalid fell inside a frame");
      if (m_info_tvalid && m_info_tuser !== (frame_beats_seen == 0)) begin
        fail($sformatf("m_info_tuser %b on beat %0d of a frame", m_info_tuser, frame_beats_seen));
      end
      if (m_info_tvalid && m_info_tready) begin
        if (m_info_tlast) begin
          if (frame_beats_seen + 1 != InfoBeats) begin
            fail($sformatf("information frame of %0d beats", frame_beats_seen + 1));
          end
          in_frame <= 1'b0;
          frame_beats_seen <= 0;
        end else begin
          in_frame <= 1'b1;
          frame_beats_seen <= frame_beats_seen + 1;
        end
      end else if (m_info_tvalid) begin
        in_frame <= 1'b1;
      end
    end
  end

  // WATCHDOGS
  // An access unanswered for 256 cycles fails, and so does a run that does
  // not reach its last cycle in its budget of wall-clock cycles.
  int axi_wait = 0;
  int stall_limit;
  int stall = 0;
  always @(posedge clk) begin
    if (!rst && (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axil_bready ||
                 s_axil_rready) && !s_axil_bvalid && !s_axil_rvalid) begin
      axi_wait <= axi_wait + 1;
    end else begin
      axi_wait <= 0;
    end
    if (axi_wait == 256) fail("AXI4-Lite access not answered in 256 cycles");

    // With the client and the codec both ready, a transmit direction that
    // neither takes client beats nor offers frames for this long has hung.
    if (stall_limit > 0 && setup_done && !rst) begin
      if ((s_data_tvalid && s_data_tready) || (m_info_tvalid && m_info_tready)) stall <= 0;
      else stall <= stall + 1;
      if (stall == stall_limit) fail($sformatf("transmit direction idle for %0d cycles",
                                              stall_limit));
    end
  end

  // SETUP
  initial begin
    string scenario_path;
    string info_path;
    string item[$];
    int seed;
    int start;
    int stop;
    scenario = new;
    if (!$value$plusargs("scenario=%s", scenario_path)) scenario_path = "scenario.txt";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!scenario.load(scenario_path)) $fatal(1, "cannot read scenario %s", scenario_path);
    seed = scenario.get_int("seed", 1);
    cycles_total = scenario.get_int("cycles", 20000);
    if (scenario.get_int("lift", LIFT) != LIFT) $fatal(1, "scenario is for another LIFT");

    fd_in  = $fopen({out_dir, "/dm_in.trc"}, "w");
    fd_out = $fopen({out_dir, "/dm_out.trc"}, "w");
    fd_axi = $fopen({out_dir, "/dm_axi.trc"}, "w");

    client_rng = new(longint'(seed) * 13 + 1);
    ready_rng = new(longint'(seed) * 13 + 2);
    fw_rng = new(longint'(seed) * 13 + 3);
    idle_rng = new(longint'(seed) * 13 + 4);
    client_data = scenario.get_string("client.data", "random");
    client_gap = scenario.get_real("client.gap", 0.0);
    if (client_data == "file") load_client(scenario.get_string("client.file", ""));
    scenario.select("client.idle", item);
    foreach (item[k]) begin
      void'($sscanf(item[k], "client.idle %d %d", start, stop));
      client_idle_start.push_back(start);
      client_idle_end.push_back(stop);
    end
`ifndef NYK_DM_SYSTEM
    ready_probability = scenario.get_real("ready.probability", 1.0);
    scenario.select("ready.low", item);
    foreach (item[k]) begin
      void'($sscanf(item[k], "ready.low %d %d", start, stop));
      ready_low_start.push_back(start);
      ready_low_end.push_back(stop);
    end
    info_path = scenario.get_string("info", "");
    if (info_path != "") load_info(info_path);
`endif
    stall_limit = scenario.get_int("watchdog.stall", 0);
    first_access = scenario.get_int("fw.first_access", 0) != 0;
    first_write_address = scenario.get_int("fw.first_write_address", 'h018);
    first_write_data = scenario.get_int("fw.first_write_data", 'hF);
    first_read_address = scenario.get_int("fw.first_read_address", 0);

    fork
      reset_control();
      firmware();
    join_none
    setup_done = 1'b1;

    while (cycle < cycles_total) @(posedge clk);
    finished = 1'b1;
    foreach (axi_cycle[k]) $fdisplay(fd_axi, "%0d %s", axi_cycle[k], axi_text[k]);
    $fclose(fd_in);
    $fclose(fd_out);
    $fclose(fd_axi);
    $display("TB_RESULT errors=%0d cycles=%0d client_beats=%0d", errors, cycle, client_beats);
    if (errors != 0) $fatal(1, "testbench found %0d errors", errors);
    $finish;
  end

  // A run that does not end in twice its length of simulated time has hung
  // in a task, which the simulator would otherwise never report.
  initial begin
    wait (setup_done);
    #(4 * cycles_total + 4000);
    $display("ERROR: watchdog, the run did not finish");
    $fatal(1, "watchdog");
  end

endmodule
