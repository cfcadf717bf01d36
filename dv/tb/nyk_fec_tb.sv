module nyk_fec_tb #(
    parameter int LIFT = 32
);
  import nyk_tb_pkg::*;

  // DUT SIGNALS
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic [63:0] s_info_tdata = '0;
  logic        s_info_tvalid = 1'b0;
  logic        s_info_tready;
  logic        s_info_tlast = 1'b0;
  logic        s_info_tuser = 1'b0;
  logic [15:0] m_code_data;
  logic        m_code_valid;
  logic [79:0] s_llr_data = '0;
  logic        s_llr_valid = 1'b0;
  logic [63:0] m_info_tdata;
  logic        m_info_tvalid;
  logic        m_info_tlast;
  logic [ 8:0] m_info_tuser;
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

  // A netlist has its lifting size built in and takes no parameter.
`ifdef NYK_TB_NETLIST
  nyk_fec dut (
`else
  nyk_fec #(
      .LIFT(LIFT)
  ) dut (
`endif
      .clk(clk),
      .rst(rst),
      .s_info_tdata(s_info_tdata),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .s_info_tlast(s_info_tlast),
      .s_info_tuser(s_info_tuser),
      .m_code_data(m_code_data),
      .m_code_valid(m_code_valid),
      .s_llr_data(s_llr_data),
      .s_llr_valid(s_llr_valid),
      .m_info_tdata(m_info_tdata),
      .m_info_tvalid(m_info_tvalid),
      .m_info_tlast(m_info_tlast),
      .m_info_tuser(m_info_tuser),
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
  // seg_cycle is zero in the first cycle after rst falls and restarts at
  // every reset. global_cycle runs on through later resets.
  int          segment = 0;
  int          seg_cycle = 0;
  int          global_cycle = 0;
  bit          started = 1'b0;

  always @(posedge clk) begin
    seg_cycle <= rst ? 0 : seg_cycle + 1;
    if (started) global_cycle <= global_cycle + 1;
  end

  // TESTBENCH STATE
  nyk_scenario     scenario;
  nyk_code         code;
  nyk_peer_tx      peer;
  nyk_channel      channel;
  nyk_info_source  source;
  nyk_rng          fw_rng;
  nyk_rng          src_rng;
  string           out_dir;
  int              errors = 0;
  int              cycles_total;
  int              fd_llr;
  int              fd_minfo;
  int              fd_mcode;
  int              fd_sinfo;
  int              fd_csr;
  int              fd_peer;
  int              fd_peer_info;
  int              fd_segment;
  int              fd_irq;
  int              fd_ready;
  int              fd_follow;
  int              fd_axi;
  int              peer_last_cycle = 0;
  bit              peer_done = 1'b0;
  bit              fw_busy = 1'b0;
  int              info_out_beats = 0;
  int              snr_frame[$];
  real             snr_value[$];

  function automatic void fail(string message);
    errors++;
    $display("ERROR [seg %0d cycle %0d]: %s", segment, seg_cycle, message);
  endfunction

  function automatic logic [79:0] pack_lanes(int lanes[16]);
    logic [79:0] packed_lanes;
    for (int i = 0; i < 16; i++) packed_lanes[5*i+:5] = 5'(lanes[i]);
    return packed_lanes;
  endfunction

  // SNR TRAJECTORY
  function automatic real snr_at_frame(int frame);
    if (snr_frame.size() == 0) return 20.0;
    if (frame <= snr_frame[0]) return snr_value[0];
    for (int k = 1; k < snr_frame.size(); k++) begin
      if (frame <= snr_frame[k]) begin
        return snr_value[k-1] + (snr_value[k] - snr_value[k-1]) *
            real'(frame - snr_frame[k-1]) / real'(snr_frame[k] - snr_frame[k-1]);
      end
    end
    return snr_value[snr_value.size()-1];
  endfunction

  // PEER DRIVER
  int llr_next = 0;
  bit llr_force = 1'b0;

  task automatic drive_llr(bit valid, int lanes[16]);
    @(posedge clk);
    if (global_cycle + 1 != llr_next) fail("peer driver lost its cycle count");
    s_llr_valid <= valid;
    s_llr_data  <= valid ? pack_lanes(lanes) : '0;
    llr_next++;
  endtask

  task automatic drive_noise();
    int lanes[16];
    foreach (lanes[i]) lanes[i] = channel.rng.below(32) - 16;
    drive_llr(1'b1, lanes);
  endtask

  // A gap beat is noise or idle. The choice is made after the edge, because
  // a reset raised in the same time step sets llr_force for the very next beat.
  task automatic drive_gap(bit noise);
    int lanes[16];
    @(posedge clk);
    if (global_cycle + 1 != llr_next) fail("peer driver lost its cycle count");
    if (noise || llr_force) begin
      foreach (lanes[i]) lanes[i] = channel.rng.below(32) - 16;
      s_llr_valid <= 1'b1;
      s_llr_data  <= pack_lanes(lanes);
    end else begin
      s_llr_valid <= 1'b0;
      s_llr_data  <= '0;
    end
    llr_next++;
  endtask

  int peer_previous_rate = 8;

  function automatic void corrupt_header(nyk_frame frame);
    int position;
    if (frame.mode == "cw_bad") begin
      // flip the same payload bits in both copies so the soft sum fails too
      for (int k = 0; k < 3; k++) begin
        position = peer.rng.below(16);
        frame.beats[4+position/16][position%16] ^= 1'b1;
        frame.beats[6+position/16][position%16] ^= 1'b1;
      end
    end else if (frame.mode == "align_bad") begin
      for (int k = 0; k < 12; k++) begin
        position = 5 * k + peer.rng.below(5);
        frame.beats[position/16][position%16] ^= 1'b1;
      end
    end else if (frame.mode == "cw_old") begin
      // both copies carry a valid word that claims the previous frame's rate, no change pending
      bit [31:0] word;
      word = control_word(peer_previous_rate, peer_previous_rate, 0, frame.request);
      for (int j = 0; j < 32; j++) begin
        frame.beats[4+j/16][j%16] = word[j];
        frame.beats[6+j/16][j%16] = word[j];
      end
    end
  endfunction

  task automatic peer_driver();
    nyk_frame frame;
    int lanes[16];
    int frames;
    int start;
    int last;
    int last_start;
    int slack;
    int noise_gap;
    int beats;
    int offset;
    frames = scenario.get_int("peer.frames", 0);
    slack = scenario.get_int("peer.slack", 0);
    noise_gap = scenario.get_int("peer.noise_gaps", 0);
    last = -1;
    wait (started);
    llr_next = 1;
    for (int n = 0; n < frames; n++) begin
      if (peer_follow) begin
        peer.target = peer_accepted;
        $fdisplay(fd_follow, "D %0d %0d %0d %0d", segment, peer.frame_count, seg_cycle,
                  peer_accepted);
      end
      frame = peer.next_frame();
      channel.esn0_db = snr_at_frame(frame.index);
      corrupt_header(frame);
      beats = frame.beats.size();
      if (beats != frame_beats(frame.rate, LIFT)) fail("peer frame length");
      // Frames start the period of the earlier frame apart, which below full
      // size leaves a gap that depends on both rates.
      if (last < 0) start = scenario.get_int("peer.start", 4);
      else start = last_start + frame_period(peer_previous_rate) + slack;
      if (start < llr_next) start = llr_next;
      if (last >= 0 && aim_offset(frame.index, offset)) start = aimed_start(start, offset);

      // GAP BEFORE THE FRAME
      while (llr_next < start) drive_gap(noise_gap != 0);

      // A slipped frame starts one beat late behind a noise beat.
      if (frame.mode == "slip") begin
        drive_noise();
        start++;
      end

      $fdisplay(fd_peer, "%0d %0d %0d %0d %0d %0d %0d %0d %s %0.3f %0d", frame.index, start,
                start + beats - 1, frame.rate, frame.next_rate, frame.countdown,
                frame.request, frame.fill, frame.mode, channel.esn0_db, frame.shaped);
      $fwrite(fd_peer_info, "%0d", frame.index);
      for (int w = 0; w < info_beats(LIFT); w++) begin
        bit [63:0] word;
        for (int j = 0; j < 64; j++) word[j] = frame.info[64*w+j];
        $fwrite(fd_peer_info, " %016h", word);
      end
      $fwrite(fd_peer_info, "\n");
      for (int k = 0; k < beats; k++) begin
        if (frame.mode == "zero") foreach (lanes[i]) lanes[i] = 0;
        else if (frame.mode == "sat") foreach (lanes[i]) lanes[i] = 15;
        else if (frame.mode == "satneg") foreach (lanes[i]) lanes[i] = -16;
        else channel.beat(frame.beats[k], lanes);
        drive_llr(1'b1, lanes);
      end
      last = start + beats - 1;
      last_start = start;
      peer_previous_rate = frame.rate;
    end
    drive_llr(1'b0, lanes);
    peer_last_cycle = last;
    peer_done = 1'b1;
  endtask

  // PEER RECEIVER
  // The far end finds our headers on m_code by the exact alignment word and
  // a valid control word, and takes a new REQUEST after three consecutive
  // accepted words. The state is updated with nonblocking assignments so
  // that the peer driver, which decides its next frame on the same edge,
  // always sees the value from before that edge.
  bit          peer_follow = 1'b0;
  int          peer_accepted = 8;
  int          peer_candidate = -1;
  int          peer_repeats = 0;
  bit [15:0]   peer_beats[8];

  function automatic bit peer_word_valid(bit [31:0] word);
    return crc16(word[15:0]) == word[31:16] && word[3:0] <= 4'd8 && word[7:4] <= 4'd8 &&
        word[13:10] <= 4'd8;
  endfunction

  always @(posedge clk) begin
    bit [63:0] align;
    bit [31:0] first_copy;
    bit [31:0] second_copy;
    int request;
    if (started && !rst && m_code_valid && peer_follow) begin
      for (int k = 0; k < 7; k++) peer_beats[k] = peer_beats[k+1];
      peer_beats[7] = m_code_data;
      align = {peer_beats[3], peer_beats[2], peer_beats[1], peer_beats[0]};
      first_copy = {peer_beats[5], peer_beats[4]};
      second_copy = {peer_beats[7], peer_beats[6]};
      if ((align == AlignWord || align == ~AlignWord) && first_copy == second_copy &&
          peer_word_valid(first_copy)) begin
        request = int'(first_copy[13:10]);
        if (request == peer_candidate && peer_repeats >= 2 && request != peer_accepted) begin
          peer_accepted <= request;
          $fdisplay(fd_follow, "A %0d %0d %0d", segment, seg_cycle, request);
        end
        if (request == peer_candidate) peer_repeats <= peer_repeats + 1;
        else peer_repeats <= 1;
        peer_candidate <= request;
      end
    end
  end

  // OUR FRAMES ON THE LINE
  // The last of our headers seen on m_code, from which the peer predicts our
  // next frame decisions when it aims its own headers at them.
  int          ours_start = -1;
  int          ours_rate = 8;
  int          ours_next = 8;
  int          ours_countdown = 0;
  bit [15:0]   ours_beats[8];
  int          aim_at[int];
  int          aim_step = 200;

  always @(posedge clk) begin
    bit [63:0] align;
    bit [31:0] word;
    if (rst) begin
      ours_start <= -1;
    end else if (started && m_code_valid) begin
      for (int k = 0; k < 7; k++) ours_beats[k] = ours_beats[k+1];
      ours_beats[7] = m_code_data;
      align = {ours_beats[3], ours_beats[2], ours_beats[1], ours_beats[0]};
      word = {ours_beats[5], ours_beats[4]};
      if ((align == AlignWord || align == ~AlignWord) && word == {ours_beats[7], ours_beats[6]} &&
          peer_word_valid(word)) begin
        ours_start <= seg_cycle - 7;
        ours_rate <= int'(word[3:0]);
        ours_next <= int'(word[7:4]);
        ours_countdown <= int'(word[9:8]);
      end
    end
  end

  function automatic bit aim_offset(int frame, output int offset);
    int first;
    bit found;
    found = 1'b0;
    foreach (aim_at[f]) begin
      if (f <= frame && (!found || f > first)) begin
        first = f;
        found = 1'b1;
      end
    end
    if (found) offset = aim_at[first];
    return found;
  endfunction

  // The start that puts the last beat of the peer's header `offset` cycles
  // after one of our predicted decisions, at most aim_step cycles after the
  // earliest start. A larger delay would leave the frame before it too little
  // decoding time, so the peer then moves only aim_step closer.
  function automatic int aimed_start(int earliest, int offset);
    int shift;
    int header_end;
    int frame_start;
    int rate;
    int next_rate;
    int countdown;
    int decision;
    int delay;
    if (ours_start < 0) return earliest;
    shift = global_cycle - seg_cycle;
    header_end = earliest + 7 - shift;
    frame_start = ours_start;
    rate = ours_rate;
    next_rate = ours_next;
    countdown = ours_countdown;
    for (int k = 0; k < 8; k++) begin
      frame_start += frame_period(rate);
      if (next_rate != rate && countdown == 0) rate = next_rate;
      else if (next_rate != rate) countdown--;
      decision = frame_start - 4;
      if (decision + offset >= header_end) begin
        delay = decision + offset - header_end;
        return earliest + ((delay > aim_step) ? aim_step : delay);
      end
    end
    return earliest;
  endfunction

  // LOOPBACK DRIVER
  task automatic loopback_driver();
    int lanes[16];
    wait (started);
    forever begin
      @(posedge clk);
      if (!rst && m_code_valid) begin
        channel.beat(m_code_data, lanes);
        s_llr_valid <= 1'b1;
        s_llr_data  <= pack_lanes(lanes);
      end else begin
        s_llr_valid <= 1'b0;
        s_llr_data  <= '0;
      end
    end
  endtask

  // INFORMATION SOURCE DRIVER
  int info_index = 0;
  int info_idle_start[$];
  int info_idle_end[$];
  real info_gap = 0.0;
  bit info_force = 1'b0;
  bit info_idle_user = 1'b0;  // s_info_tuser high while s_info_tvalid is low

  function automatic bit info_idle(int cycle);
    foreach (info_idle_start[k]) begin
      if (cycle >= info_idle_start[k] && cycle < info_idle_end[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic info_driver();
    nyk_info_beat item;
    wait (started);
    forever begin
      @(posedge clk);
      if (s_info_tvalid && s_info_tready && !rst) begin
        info_index++;
        s_info_tvalid <= 1'b0;
      end
      if (!s_info_tvalid || (s_info_tready && !rst)) begin
        if (info_index < source.beats.size() && (info_force ||
            (!info_idle(global_cycle + 1) && !src_rng.chance(info_gap)))) begin
          item = source.beats[info_index];
          s_info_tvalid <= 1'b1;
          s_info_tdata  <= item.data;
          s_info_tlast  <= item.last;
          s_info_tuser  <= item.user;
        end else begin
          s_info_tvalid <= 1'b0;
          s_info_tuser  <= info_idle_user;
        end
      end
    end
  endtask

  // FIRMWARE MODEL
  task automatic axi_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                           output bit [1:0] response);
    int start;
    start = seg_cycle;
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
    $fdisplay(fd_csr, "%0d %0d %0d W %03h %08h %1h %0d", segment, start, seg_cycle, address,
              data, strobe, response);
  endtask

  task automatic axi_read(bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
    int start;
    start = seg_cycle;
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
    $fdisplay(fd_csr, "%0d %0d %0d R %03h %08h f %0d", segment, start, seg_cycle, address, data,
              response);
  endtask

  // EXACT-CYCLE ACCESSES
  // Address and data go out together in the cycle after the call and every
  // ready of the response side is already high, so the handshake cycle is
  // fixed by the block alone. The response ready is dropped at the falling
  // edge, because clearing it in the time step in which the next access
  // raises it again loses the raise in the simulator.
  task automatic axi_write_exact(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                                 output bit [1:0] response);
    int start;
    start = seg_cycle;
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
    $fdisplay(fd_csr, "%0d %0d %0d W %03h %08h %1h %0d", segment, start, seg_cycle, address,
              data, strobe, response);
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axi_read_exact(bit [11:0] address, output bit [31:0] data,
                                output bit [1:0] response);
    int start;
    start = seg_cycle;
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_arready || rst);
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid || rst) @(posedge clk);
    data = s_axil_rdata;
    response = s_axil_rresp;
    $fdisplay(fd_csr, "%0d %0d %0d R %03h %08h f %0d", segment, start, seg_cycle, address, data,
              response);
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // The simulator's $sscanf gives -1 when the line ends before the last
  // conversion, so the fields of a short operation are counted here.
  function automatic int field_count(string line);
    int count;
    bit in_token;
    count = 0;
    in_token = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n") in_token = 1'b0;
      else if (!in_token) begin
        in_token = 1'b1;
        count++;
      end
    end
    return count - 1;
  endfunction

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
    wait (started);
    foreach (ops[k]) begin
      extra = 32'hFFFF_FFFF;
      expected_response = 0;
      fields = $sscanf(ops[k], "fw %d %s %h %h %h %d", at, kind, address, data, extra,
                       expected_response);
      fields = field_count(ops[k]);
      while (global_cycle < at || fw_busy || rst) @(posedge clk);
      fw_busy = 1'b1;
      if (kind == "write") begin
        axi_write(12'(address), data, (fields >= 5) ? 4'(extra) : 4'hF, response);
        if (fields >= 6 && response != 2'(expected_response)) begin
          fail($sformatf("write %03h answered %0d, expected %0d", address, response,
                         expected_response));
        end
      end else if (kind == "wx") begin
        axi_write_exact(12'(address), data, (fields >= 5) ? 4'(extra) : 4'hF, response);
        if (fields >= 6 && response != 2'(expected_response)) begin
          fail($sformatf("write %03h answered %0d, expected %0d", address, response,
                         expected_response));
        end
      end else if (kind == "rx") begin
        axi_read_exact(12'(address), read_data, response);
        if (fields >= 4 && (read_data & extra) != (data & extra)) begin
          fail($sformatf("read %03h gave %08h, expected %08h under mask %08h", address,
                         read_data, data, extra));
        end
        if (fields >= 6 && response != 2'(expected_response)) begin
          fail($sformatf("read %03h answered %0d, expected %0d", address, response,
                         expected_response));
        end
      end else if (kind == "read") begin
        axi_read(12'(address), read_data, response);
        if (fields >= 4 && (read_data & extra) != (data & extra)) begin
          fail($sformatf("read %03h gave %08h, expected %08h under mask %08h", address,
                         read_data, data, extra));
        end
        if (fields >= 6 && response != 2'(expected_response)) begin
          fail($sformatf("read %03h answered %0d, expected %0d", address, response,
                         expected_response));
        end
      end
      fw_busy = 1'b0;
    end
  endtask

  // RESET CONTROL
  // A later reset holds rst for `length` cycles. At its last cycle every
  // input port is given a transfer so that the first cycle after reset
  // carries one on every port.
  int first_read_address = 0;

  task automatic first_cycle_access();
    bit [1:0] response;
    bit [31:0] read_data;
    int write_done;
    int read_done;
    int start;
    fw_busy = 1'b1;
    start = seg_cycle;
    s_axil_awaddr  <= 12'h04C;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= 32'h0000_003F;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    s_axil_araddr  <= 12'(first_read_address);
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    write_done = 0;
    read_done = 0;
    while (!(write_done == 7 && read_done == 3)) begin
      @(posedge clk);
      if (seg_cycle == 0 && !(s_axil_awready && s_axil_wready && s_axil_arready)) begin
        $display("NOTE: an AXI4-Lite ready was low in the first cycle after reset");
      end
      if (seg_cycle == 0) begin
        info_force = 1'b0;
        llr_force  = 1'b0;
      end
      if (!rst && s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 1'b0;
        write_done |= 1;
      end
      if (!rst && s_axil_wvalid && s_axil_wready) begin
        s_axil_wvalid <= 1'b0;
        write_done |= 2;
      end
      if (!rst && s_axil_bvalid && s_axil_bready) begin
        s_axil_bready <= 1'b0;
        write_done |= 4;
        if (s_axil_bresp != 2'd0) fail("first-cycle write of IRQ_ENABLE not OKAY");
        $fdisplay(fd_csr, "%0d %0d %0d W 04c 0000003f f %0d", segment, 0, seg_cycle,
                  s_axil_bresp);
      end
      if (!rst && s_axil_arvalid && s_axil_arready) begin
        s_axil_arvalid <= 1'b0;
        read_done |= 1;
      end
      if (!rst && s_axil_rvalid && s_axil_rready) begin
        s_axil_rready <= 1'b0;
        read_done |= 2;
        if (first_read_address == 0 && s_axil_rdata != 32'h4E59_4B01) begin
          fail("first-cycle read of ID");
        end
        $fdisplay(fd_csr, "%0d %0d %0d R %03h %08h f %0d", segment, 0, seg_cycle,
                  12'(first_read_address), s_axil_rdata, s_axil_rresp);
      end
      if (seg_cycle > 64) begin
        fail("first-cycle AXI4-Lite access not answered");
        break;
      end
    end
    fw_busy = 1'b0;
  endtask

  task automatic raise_reset();
    rst <= 1'b1;
    segment <= segment + 1;
    info_force = 1'b1;
    llr_force = 1'b1;
  endtask

  // ACCESSES CUT BY A RESET
  // Each phase drives one access up to a fixed point and raises rst in the
  // cycle named by the phase. The master is not reset with the block, so a
  // valid that is still high stays high until the first-cycle access takes
  // the bus over in the last reset cycle.
  function automatic bit handshake(string channel);
    case (channel)
      "write address": return s_axil_awvalid && s_axil_awready;
      "write data": return s_axil_wvalid && s_axil_wready;
      "read address": return s_axil_arvalid && s_axil_arready;
      "bvalid": return s_axil_bvalid;
      "rvalid": return s_axil_rvalid;
      default: return 1'b0;
    endcase
  endfunction

  task automatic wait_handshake(string channel);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!handshake(channel) && waited < 64);
    if (!handshake(channel)) fail($sformatf("cut access: no %s handshake before the reset", channel));
  endtask

  task automatic wait_response(string channel);
    int waited;
    waited = 0;
    while (!handshake(channel) && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    if (!handshake(channel)) fail($sformatf("cut access: no %s before the reset", channel));
  endtask

  task automatic start_write(bit [11:0] address, bit [31:0] data, bit address_phase,
                             bit data_phase, bit response_ready);
    s_axil_awaddr  <= address;
    s_axil_awvalid <= address_phase;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= data_phase;
    s_axil_bready  <= response_ready;
  endtask

  task automatic start_read(bit [11:0] address, bit response_ready);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= response_ready;
  endtask

  // Both handshakes of a write, in whichever order they come.
  task automatic wait_write_accepted();
    bit address_done;
    bit data_done;
    int waited;
    address_done = 1'b0;
    data_done = 1'b0;
    waited = 0;
    while (!(address_done && data_done) && waited < 64) begin
      @(posedge clk);
      waited++;
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 1'b0;
        address_done = 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        s_axil_wvalid <= 1'b0;
        data_done = 1'b1;
      end
    end
    if (!(address_done && data_done)) fail("cut access: write not accepted before the reset");
  endtask

  task automatic cut_access(string phase, bit [11:0] address, bit [31:0] data);
    case (phase)
      "ar_accepted": begin
        start_read(address, 1'b1);
        wait_handshake("read address");
        s_axil_arvalid <= 1'b0;
        raise_reset();
      end
      "ar_response": begin
        start_read(address, 1'b1);
        wait_handshake("read address");
        s_axil_arvalid <= 1'b0;
        @(posedge clk);
        raise_reset();
      end
      "r_held": begin
        start_read(address, 1'b0);
        wait_handshake("read address");
        s_axil_arvalid <= 1'b0;
        wait_response("rvalid");
        repeat (3) @(posedge clk);
        raise_reset();
      end
      "aw_only": begin
        start_write(address, data, 1'b1, 1'b0, 1'b1);
        wait_handshake("write address");
        s_axil_awvalid <= 1'b0;
        repeat (3) @(posedge clk);
        raise_reset();
      end
      "w_only": begin
        start_write(address, data, 1'b0, 1'b1, 1'b1);
        wait_handshake("write data");
        s_axil_wvalid <= 1'b0;
        repeat (3) @(posedge clk);
        raise_reset();
      end
      "w_accepted": begin
        start_write(address, data, 1'b1, 1'b1, 1'b1);
        wait_write_accepted();
        raise_reset();
      end
      "b_response": begin
        start_write(address, data, 1'b1, 1'b1, 1'b1);
        wait_write_accepted();
        @(posedge clk);
        raise_reset();
      end
      "b_held": begin
        start_write(address, data, 1'b1, 1'b1, 1'b0);
        wait_write_accepted();
        wait_response("bvalid");
        repeat (3) @(posedge clk);
        raise_reset();
      end
      "both_held": begin
        start_write(address, data, 1'b1, 1'b1, 1'b0);
        start_read(address, 1'b0);
        fork
          wait_write_accepted();
          begin
            wait_handshake("read address");
            s_axil_arvalid <= 1'b0;
          end
        join
        wait_response("bvalid");
        wait_response("rvalid");
        repeat (2) @(posedge clk);
        raise_reset();
      end
      "aw_in_reset": begin
        start_write(address, data, 1'b1, 1'b1, 1'b1);
        raise_reset();
      end
      "ar_in_reset": begin
        start_read(address, 1'b1);
        raise_reset();
      end
      "info_last", "info_before_last": begin
        // The sampled beat is the one of the cycle just ended, so rst rises
        // in the cycle after it.
        int beat;
        beat = info_beats(LIFT) - ((phase == "info_last") ? 2 : 3);
        do @(posedge clk); while (!(m_info_tvalid && info_out_beats == beat));
        raise_reset();
      end
      default: begin
        fail($sformatf("unknown reset phase %s", phase));
        raise_reset();
      end
    endcase
  endtask

  task automatic reset_control();
    string resets[$];
    string phase;
    int at;
    int length;
    int address;
    int data;
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    started <= 1'b1;
    $fdisplay(fd_segment, "0 0");
    scenario.select("rst", resets);
    foreach (resets[k]) begin
      phase = "";
      address = 0;
      data = 0;
      void'($sscanf(resets[k], "rst %d %d %s %h %h", at, length, phase, address, data));
      if (field_count(resets[k]) < 3) phase = "";
      while (global_cycle < at) @(posedge clk);
      while (fw_busy) @(posedge clk);
      // Claim the bus in this time step so that no firmware access starts with the reset.
      fw_busy = 1'b1;
      if (phase == "") raise_reset();
      else cut_access(phase, 12'(address), data);
      repeat (length - 1) @(posedge clk);
      // A one-cycle reset gets here before the segment number has moved.
      $fdisplay(fd_segment, "%0d %0d", (length > 1) ? segment : segment + 1, global_cycle + 2);
      $fdisplay(fd_segment, "length %0d %0d %s", (length > 1) ? segment : segment + 1, length,
                (phase == "") ? "plain" : phase);
      first_cycle_access();
    end
  endtask

  // FIRST RESET CYCLE
  // Registered valids may still show their last value here, which is logged
  // so that the checks can tell which phase a reset really hit.
  logic rst_before = 1'b0;
  always @(posedge clk) begin
    if (started && rst && !rst_before) begin
      $fdisplay(fd_segment, "edge %0d %0d %0d %0d %0d %0d", segment, m_info_tvalid,
                m_info_tlast, s_axil_bvalid && s_axil_bready, s_axil_rvalid && s_axil_rready,
                m_code_valid);
    end
    rst_before <= rst;
  end

  // TRACES
  always @(posedge clk) begin
    if (started && !rst) begin
      if (s_llr_valid) begin
        $fwrite(fd_llr, "%0d %0d", segment, seg_cycle);
        for (int i = 0; i < 16; i++) begin
          int lane;
          lane = int'($signed(s_llr_data[5*i+:5]));
          $fwrite(fd_llr, " %0d", lane);
        end
        $fwrite(fd_llr, "\n");
      end
      if (m_info_tvalid) begin
        $fdisplay(fd_minfo, "%0d %0d %016h %0d %03h", segment, seg_cycle, m_info_tdata,
                  m_info_tlast, m_info_tuser);
      end
      if (m_code_valid) $fdisplay(fd_mcode, "%0d %0d %04h", segment, seg_cycle, m_code_data);
      if (s_info_tvalid && s_info_tready) begin
        $fdisplay(fd_sinfo, "%0d %0d %016h %0d %0d", segment, seg_cycle, s_info_tdata,
                  s_info_tlast, s_info_tuser);
      end
    end
  end

  // IRQ LEVEL CHANGES
  logic irq_seen = 1'b0;
  always @(posedge clk) begin
    if (started && !rst) begin
      if (seg_cycle == 0 || irq != irq_seen) $fdisplay(fd_irq, "%0d %0d %0d", segment, seg_cycle, irq);
      irq_seen <= irq;
    end
  end

  // S_INFO_TREADY LEVEL CHANGES
  logic ready_seen = 1'b0;
  always @(posedge clk) begin
    if (started && !rst) begin
      if (seg_cycle == 0 || s_info_tready != ready_seen) begin
        $fdisplay(fd_ready, "%0d %0d %0d", segment, seg_cycle, s_info_tready);
      end
      ready_seen <= s_info_tready;
    end
  end

  // FIRST CYCLE AFTER A RESET
  always @(posedge clk) begin
    if (started && !rst && seg_cycle == 0 && segment > 0) begin
      $fdisplay(fd_segment, "first %0d %0d %0d %0d %0d %0d", segment,
                s_info_tvalid && s_info_tready, s_llr_valid, s_axil_awvalid && s_axil_awready,
                s_axil_wvalid && s_axil_wready, s_axil_arvalid && s_axil_arready);
    end
  end

  // AXI4-LITE HANDSHAKES
  logic axi_bvalid_seen = 1'b0;
  logic axi_rvalid_seen = 1'b0;
  always @(posedge clk) begin
    if (started && !rst) begin
      if (s_axil_awvalid && s_axil_awready) $fdisplay(fd_axi, "%0d %0d AW %03h", segment, seg_cycle, s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) $fdisplay(fd_axi, "%0d %0d W %08h %1h", segment, seg_cycle, s_axil_wdata, s_axil_wstrb);
      if (s_axil_bvalid && !axi_bvalid_seen) $fdisplay(fd_axi, "%0d %0d BV %0d", segment, seg_cycle, s_axil_bresp);
      if (s_axil_bvalid && s_axil_bready) $fdisplay(fd_axi, "%0d %0d B %0d", segment, seg_cycle, s_axil_bresp);
      if (s_axil_arvalid && s_axil_arready) $fdisplay(fd_axi, "%0d %0d AR %03h", segment, seg_cycle, s_axil_araddr);
      if (s_axil_rvalid && !axi_rvalid_seen) $fdisplay(fd_axi, "%0d %0d RV %08h", segment, seg_cycle, s_axil_rdata);
      if (s_axil_rvalid && s_axil_rready) $fdisplay(fd_axi, "%0d %0d R %08h %0d", segment, seg_cycle, s_axil_rdata, s_axil_rresp);
    end
    axi_bvalid_seen <= s_axil_bvalid && !(s_axil_bvalid && s_axil_bready) && !rst;
    axi_rvalid_seen <= s_axil_rvalid && !(s_axil_rvalid && s_axil_rready) && !rst;
  end

  // READIES HELD LOW WHILE AN ACCESS IS OPEN
  bit axi_strict = 1'b0;
  bit aw_open = 1'b0;
  bit w_open = 1'b0;
  bit ar_open = 1'b0;
  always @(posedge clk) begin
    if (rst) begin
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
    end else if (started) begin
      if (axi_strict && aw_open && s_axil_awready) fail("awready high while a write is open");
      if (axi_strict && w_open && s_axil_wready) fail("wready high while a write is open");
      if (axi_strict && ar_open && s_axil_arready) fail("arready high while a read is open");
      if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
      if (s_axil_bvalid && s_axil_bready) begin
        aw_open <= 1'b0;
        w_open <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) ar_open <= 1'b1;
      if (s_axil_rvalid && s_axil_rready) ar_open <= 1'b0;
    end
  end

  // RESPONSES ONLY FOR ACCESSES SINCE RESET
  // A response needs an access whose handshakes all came after the last
  // reset. One that was cut by the reset must never be answered.
  int writes_addressed = 0;
  int writes_filled = 0;
  int writes_answered = 0;
  int reads_addressed = 0;
  int reads_answered = 0;
  always @(posedge clk) begin
    if (rst) begin
      writes_addressed <= 0;
      writes_filled <= 0;
      writes_answered <= 0;
      reads_addressed <= 0;
      reads_answered <= 0;
    end else if (started) begin
      if (s_axil_bvalid && writes_answered >= writes_addressed) fail("bvalid without a write address since reset");
      if (s_axil_bvalid && writes_answered >= writes_filled) fail("bvalid without write data since reset");
      if (s_axil_rvalid && reads_answered >= reads_addressed) fail("rvalid without a read since reset");
      if (s_axil_awvalid && s_axil_awready) writes_addressed <= writes_addressed + 1;
      if (s_axil_wvalid && s_axil_wready) writes_filled <= writes_filled + 1;
      if (s_axil_bvalid && s_axil_bready) writes_answered <= writes_answered + 1;
      if (s_axil_arvalid && s_axil_arready) reads_addressed <= reads_addressed + 1;
      if (s_axil_rvalid && s_axil_rready) reads_answered <= reads_answered + 1;
    end
  end

  // PROTOCOL ASSERTIONS
  property p_ready_low_in_reset;
    @(posedge clk) rst |-> !s_info_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset)
  else fail("a ready output is high while rst is high");

  property p_valid_low_in_reset;
    @(posedge clk) rst |->
        !m_code_valid && !m_info_tvalid && !s_axil_bvalid && !s_axil_rvalid && !irq;
  endproperty
  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset)
  else fail("a valid output or irq is high while rst is high");

  // The last reset edge clears every registered valid, so none is high in the first cycle after it.
  property p_valid_low_after_reset;
    @(posedge clk) started && !rst && $past(rst) |->
        !m_code_valid && !m_info_tvalid && !s_axil_bvalid && !s_axil_rvalid && !irq;
  endproperty
  a_valid_low_after_reset :
  assert property (p_valid_low_after_reset)
  else fail("a valid output or irq is high in the first cycle after reset");

  property p_no_unknown;
    @(posedge clk) started && !rst |->
        !$isunknown({s_info_tready, m_code_valid, m_info_tvalid, s_axil_awready,
                     s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq});
  endproperty
  a_no_unknown :
  assert property (p_no_unknown)
  else fail("unknown value on a control output");

  property p_no_unknown_data;
    @(posedge clk) started && !rst |->
        (!m_code_valid || !$isunknown(m_code_data)) &&
        (!m_info_tvalid || !$isunknown({m_info_tdata, m_info_tlast, m_info_tuser})) &&
        (!s_axil_rvalid || !$isunknown({s_axil_rdata, s_axil_rresp})) &&
        (!s_axil_bvalid || !$isunknown(s_axil_bresp));
  endproperty
  a_no_unknown_data :
  assert property (p_no_unknown_data)
  else fail("unknown value on an output data bus");

`ifdef NYK_TB_UNKNOWN_START
  // CONTROL OUTPUTS AFTER AN UNKNOWN START
  // Only a four-state run that leaves the design's registers unknown can fail
  // these. Stream sidebands count as control here, so tlast and tuser must be
  // known even while tvalid is low.
  property p_control_known;
    @(posedge clk) started && !rst |->
        !$isunknown({s_info_tready, m_code_valid, m_info_tvalid, m_info_tlast, m_info_tuser,
                     s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                     s_axil_rvalid, irq});
  endproperty
  a_control_known :
  assert property (p_control_known)
  else fail("unknown value on a control output after reset");

  // The valids are registered, so the first edge of the first reset is skipped.
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  property p_control_known_in_reset;
    @(posedge clk) clocked && rst && $past(rst) |->
        !$isunknown({s_info_tready, m_code_valid, m_info_tvalid, s_axil_awready, s_axil_wready,
                     s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq});
  endproperty
  a_control_known_in_reset :
  assert property (p_control_known_in_reset)
  else fail("unknown value on a valid, ready or irq output during reset");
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

  property p_info_frame_continuous;
    @(posedge clk) disable iff (rst)
        m_info_tvalid && !m_info_tlast |=> m_info_tvalid && $stable(m_info_tuser);
  endproperty
  a_info_frame_continuous :
  assert property (p_info_frame_continuous)
  else fail("m_info frame interrupted or tuser changed within a frame");

  property p_irq_level;
    @(posedge clk) disable iff (rst) irq |-> $past(!rst);
  endproperty
  a_irq_level :
  assert property (p_irq_level)
  else fail("irq high in the first cycle after reset");

  // M_INFO FRAME LENGTH
  always @(posedge clk) begin
    if (rst) info_out_beats <= 0;
    else if (m_info_tvalid) begin
      if (m_info_tlast) begin
        if (info_out_beats + 1 != info_beats(LIFT)) begin
          fail($sformatf("m_info frame of %0d beats", info_out_beats + 1));
        end
        info_out_beats <= 0;
      end else begin
        info_out_beats <= info_out_beats + 1;
      end
    end
  end

  // WATCHDOGS
  int code_idle = 0;
  bit code_seen = 1'b0;
  int info_stall = 0;
  int axi_wait = 0;
  int rx_idle = 0;
  bit rx_seen = 1'b0;
  int rx_watchdog = 0;

  always @(posedge clk) begin
    if (started && !rst) begin
      if (m_code_valid) begin
        code_seen <= 1'b1;
        code_idle <= 0;
      end else begin
        code_idle <= code_idle + 1;
        if (!code_seen && seg_cycle == 64) fail("m_code_valid did not rise within 64 cycles");
        if (code_seen && code_idle == frame_period(8)) fail("transmit hang: m_code idle");
      end

      if (s_info_tvalid && !s_info_tready) info_stall <= info_stall + 1;
      else info_stall <= 0;
      if (info_stall == 3 * frame_period(8)) fail("s_info stalled for three frame periods");

      if ((s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axil_bready || s_axil_rready) &&
          !s_axil_bvalid && !s_axil_rvalid) begin
        axi_wait <= axi_wait + 1;
      end else begin
        axi_wait <= 0;
      end
      if (axi_wait == 256) fail("AXI4-Lite access not answered in 256 cycles");

      if (m_info_tvalid) begin
        rx_seen <= 1'b1;
        rx_idle <= 0;
      end else begin
        rx_idle <= rx_idle + 1;
      end
      if (rx_watchdog > 0 && rx_seen && !peer_done && rx_idle == rx_watchdog) begin
        fail("receive hang: no m_info beat within the watchdog window");
      end
    end else begin
      code_seen <= 1'b0;
      code_idle <= 0;
      info_stall <= 0;
      axi_wait <= 0;
      rx_seen <= 1'b0;
      rx_idle <= 0;
    end
  end

  // SETUP
  function automatic void load_peer_schedule();
    string items[$];
    int frame;
    int value;
    int count;
    string mode;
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
    scenario.select("peer.aim", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.aim %d %d", frame, value));
      aim_at[frame] = value;
    end
    aim_step = scenario.get_int("peer.aim_step", 200);
    scenario.select("peer.shaped", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.shaped %d %d", frame, value));
      peer.shaped_at[frame] = 1'(value);
    end
    scenario.select("peer.fill", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "peer.fill %d %d %d", frame, count, value));
      for (int f = frame; f < frame + count; f++) peer.fill_at[f] = 1'(value);
    end
    scenario.select("chan.mode", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "chan.mode %d %d %s", frame, count, mode));
      for (int f = frame; f < frame + count; f++) peer.mode_at[f] = mode;
    end
    scenario.select("chan.snr", items);
    foreach (items[k]) begin
      real db;
      void'($sscanf(items[k], "chan.snr %d %f", frame, db));
      snr_frame.push_back(frame);
      snr_value.push_back(db);
    end
  endfunction

  function automatic void load_source();
    string items[$];
    int frames;
    int frame;
    int position;
    string kind;
    string error_kind[int];
    int error_position[int];
    int start;
    int stop;
    int marks[$];
    frames = scenario.get_int("src.frames", 0);
    info_gap = scenario.get_real("src.gap", 0.0);
    info_idle_user = scenario.get_int("src.idle_user", 0) != 0;
    scenario.select("src.error", items);
    foreach (items[k]) begin
      position = 0;
      void'($sscanf(items[k], "src.error %d %s %d", frame, kind, position));
      error_kind[frame] = kind;
      error_position[frame] = position;
    end

    // A restart cuts its frame and marks the first beat of the next one.
    scenario.select("src.restart", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "src.restart %d %d", frame, position));
      error_kind[frame] = "cut";
      error_position[frame] = position;
      marks.push_back(frame + 1);
      marks.push_back(0);
    end
    for (int f = 0; f < frames; f++) begin
      if (error_kind.exists(f)) source.add_frame(error_kind[f], error_position[f]);
      else source.add_frame("none", 0);
    end

    // START MARKS
    scenario.select("src.mark", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "src.mark %d %d", frame, position));
      marks.push_back(frame);
      marks.push_back(position);
    end
    for (int k = 0; k < marks.size(); k += 2) begin
      if (!source.mark(marks[k], marks[k+1])) begin
        $fatal(1, "start mark on beat %0d of source frame %0d, which has no such beat",
               marks[k+1], marks[k]);
      end
    end
    scenario.select("src.idle", items);
    foreach (items[k]) begin
      void'($sscanf(items[k], "src.idle %d %d", start, stop));
      info_idle_start.push_back(start);
      info_idle_end.push_back(stop);
    end
  endfunction

  initial begin
    string scenario_path;
    string table_path;
    int seed;
    scenario = new;
    if (!$value$plusargs("scenario=%s", scenario_path)) scenario_path = "scenario.txt";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!scenario.load(scenario_path)) $fatal(1, "cannot read scenario %s", scenario_path);
    if (scenario.get_int("lift", LIFT) != LIFT) $fatal(1, "scenario is for another LIFT");
    seed = scenario.get_int("seed", 1);
    cycles_total = scenario.get_int("cycles", 20000);
    rx_watchdog = scenario.get_int("watchdog.rx", 0);

    table_path = scenario.get_string("code_table", "code_table.txt");
    code = new(LIFT);
    if (!code.load(table_path)) $fatal(1, "cannot load code table %s", table_path);
    peer = new(code, longint'(seed) * 7 + 1);
    channel = new(longint'(seed) * 7 + 2);
    source = new(LIFT, longint'(seed) * 7 + 3);
    fw_rng = new(longint'(seed) * 7 + 4);
    src_rng = new(longint'(seed) * 7 + 5);
    channel.gain = scenario.get_real("chan.gain", 1.0);
    channel.scale = scenario.get_real("chan.scale", 1.0);
    channel.clean = scenario.get_int("chan.clean", 0) != 0;
    channel.esn0_db = scenario.get_real("chan.loopback_snr", 20.0);
    peer.fill_probability = scenario.get_real("peer.fill_probability", 0.0);
    peer.start_rate(scenario.get_int("peer.start_rate", 8));
    peer.request = scenario.get_int("peer.start_request", 8);
    peer.fill_sequence = scenario.get_int("peer.fill_sequence", 0) != 0;
    peer_follow = scenario.get_int("peer.follow", 0) != 0;
    peer.shape_weight = scenario.get_int("peer.shape_weight", 0);
    source.shape_weight = scenario.get_int("src.shape_weight", 0);
    load_peer_schedule();
    load_source();

    fd_llr = $fopen({out_dir, "/llr.trc"}, "w");
    fd_minfo = $fopen({out_dir, "/minfo.trc"}, "w");
    fd_mcode = $fopen({out_dir, "/mcode.trc"}, "w");
    fd_sinfo = $fopen({out_dir, "/sinfo.trc"}, "w");
    fd_csr = $fopen({out_dir, "/csr.trc"}, "w");
    fd_peer = $fopen({out_dir, "/peer.trc"}, "w");
    fd_peer_info = $fopen({out_dir, "/peer_info.trc"}, "w");
    fd_segment = $fopen({out_dir, "/segments.trc"}, "w");
    fd_irq = $fopen({out_dir, "/irq.trc"}, "w");
    fd_ready = $fopen({out_dir, "/ready.trc"}, "w");
    fd_follow = $fopen({out_dir, "/follow.trc"}, "w");
    fd_axi = $fopen({out_dir, "/axi.trc"}, "w");
    axi_strict = scenario.get_int("fw.strict_axi", 0) != 0;
    // The prot inputs are ignored by the block, so a case can drive any value.
    s_axil_awprot = 3'(scenario.get_int("fw.prot", 0));
    s_axil_arprot = 3'(scenario.get_int("fw.prot", 0) >> 3);
    first_read_address = scenario.get_int("fw.first_read", 0);

    self_check_encoder();
    self_check_fill();

    fork
      reset_control();
      info_driver();
      firmware();
    join_none
    if (scenario.get_string("mode", "peer") == "loopback") begin
      fork
        loopback_driver();
      join_none
    end else begin
      fork
        peer_driver();
      join_none
    end

    wait (started);
    while (global_cycle < cycles_total) @(posedge clk);
    if (info_index < source.beats.size()) begin
      $display("NOTE: source sent %0d of %0d beats", info_index, source.beats.size());
    end
    $fclose(fd_llr);
    $fclose(fd_minfo);
    $fclose(fd_mcode);
    $fclose(fd_sinfo);
    $fclose(fd_csr);
    $fclose(fd_peer);
    $fclose(fd_peer_info);
    $fclose(fd_segment);
    $fclose(fd_irq);
    $fclose(fd_ready);
    $fclose(fd_follow);
    $fclose(fd_axi);
    $display("TB_RESULT errors=%0d cycles=%0d", errors, global_cycle);
    if (errors != 0) $fatal(1, "testbench found %0d errors", errors);
    $finish;
  end

  // FILL SEQUENCE SELF-CHECK
  // The first fill beat after reset is given as a number, so the peer's
  // sequence is held against it before any frame uses it.
  function automatic void self_check_fill();
    nyk_peer_tx check_peer;
    bit info[];
    bit [63:0] beat;
    check_peer = new(code, 1);
    info = new[64];
    check_peer.next_fill(info);
    foreach (info[k]) beat[k] = info[k];
    if (beat != 64'h07C0_3FF0_007C_0000) $fatal(1, "peer fill sequence starts with %016h", beat);
  endfunction

  // ENCODER SELF-CHECK
  // The peer encoder must give H.c = 0 at every rate before it is trusted.
  function automatic void self_check_encoder();
    bit info[];
    bit codeword[];
    nyk_rng check_rng;
    check_rng = new(99);
    info = new[InfoCols * LIFT];
    foreach (info[k]) info[k] = 1'(check_rng.next() >> 63);
    code.encode(info, codeword);
    for (int rate = 0; rate <= 8; rate++) begin
      if (code.syndrome_weight(codeword, rate) != 0) begin
        $fatal(1, "peer encoder gives a nonzero syndrome at rate %0d", rate);
      end
    end
  endfunction

endmodule
