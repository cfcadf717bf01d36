module nyk_dm_system_tb #(
    parameter int LIFT = 256
) (
    input  logic        clk,
    input  logic        rst,
    input  int          cycle,
    input  logic [63:0] dm_info_tdata,
    input  logic        dm_info_tvalid,
    input  logic        dm_info_tlast,
    input  logic        dm_info_tuser,
    output logic        dm_info_tready,
    output logic [63:0] codec_info_tdata,
    output logic        codec_info_tvalid,
    output logic        codec_info_tlast,
    output logic [ 8:0] codec_info_tuser
);
  import nyk_tb_pkg::*;

  // The near codec encodes the matcher's frames and the far codec decodes
  // them after the channel, so that each end has its own shaped setting. The
  // far codec's own line, all fill frames, goes back to the near codec clean.

  // CODEC SIGNALS
  logic        codec_rst[2];
  logic        own_rst[2] = '{1'b0, 1'b0};
  logic        started = 1'b0;
  logic [11:0] awaddr[2];
  logic        awvalid[2];
  logic [31:0] wdata[2];
  logic [ 3:0] wstrb[2];
  logic        wvalid[2];
  logic        bready[2];
  logic [11:0] araddr[2];
  logic        arvalid[2];
  logic        rready[2];
  logic        awready[2];
  logic        wready[2];
  logic [ 1:0] bresp[2];
  logic        bvalid[2];
  logic        arready[2];
  logic [31:0] rdata[2];
  logic [ 1:0] rresp[2];
  logic        rvalid[2];
  logic        codec_irq[2];
  logic [15:0] code_data[2];
  logic        code_valid[2];
  logic [79:0] llr_data[2];
  logic        llr_valid[2];
  logic [63:0] near_info_tdata;
  logic        near_info_tvalid;
  logic        near_info_tlast;
  logic [ 8:0] near_info_tuser;
  logic        far_info_tready;

  nyk_fec #(
      .LIFT(LIFT)
  ) near (
      .clk(clk),
      .rst(codec_rst[0]),
      .s_info_tdata(dm_info_tdata),
      .s_info_tvalid(dm_info_tvalid),
      .s_info_tready(dm_info_tready),
      .s_info_tlast(dm_info_tlast),
      .s_info_tuser(dm_info_tuser),
      .m_code_data(code_data[0]),
      .m_code_valid(code_valid[0]),
      .s_llr_data(llr_data[0]),
      .s_llr_valid(llr_valid[0]),
      .m_info_tdata(near_info_tdata),
      .m_info_tvalid(near_info_tvalid),
      .m_info_tlast(near_info_tlast),
      .m_info_tuser(near_info_tuser),
      .s_axil_awaddr(awaddr[0]),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(awvalid[0]),
      .s_axil_awready(awready[0]),
      .s_axil_wdata(wdata[0]),
      .s_axil_wstrb(wstrb[0]),
      .s_axil_wvalid(wvalid[0]),
      .s_axil_wready(wready[0]),
      .s_axil_bresp(bresp[0]),
      .s_axil_bvalid(bvalid[0]),
      .s_axil_bready(bready[0]),
      .s_axil_araddr(araddr[0]),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(arvalid[0]),
      .s_axil_arready(arready[0]),
      .s_axil_rdata(rdata[0]),
      .s_axil_rresp(rresp[0]),
      .s_axil_rvalid(rvalid[0]),
      .s_axil_rready(rready[0]),
      .irq(codec_irq[0])
  );

  nyk_fec #(
      .LIFT(LIFT)
  ) far (
      .clk(clk),
      .rst(codec_rst[1]),
      .s_info_tdata(64'd0),
      .s_info_tvalid(1'b0),
      .s_info_tready(far_info_tready),
      .s_info_tlast(1'b0),
      .s_info_tuser(1'b0),
      .m_code_data(code_data[1]),
      .m_code_valid(code_valid[1]),
      .s_llr_data(llr_data[1]),
      .s_llr_valid(llr_valid[1]),
      .m_info_tdata(codec_info_tdata),
      .m_info_tvalid(codec_info_tvalid),
      .m_info_tlast(codec_info_tlast),
      .m_info_tuser(codec_info_tuser),
      .s_axil_awaddr(awaddr[1]),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(awvalid[1]),
      .s_axil_awready(awready[1]),
      .s_axil_wdata(wdata[1]),
      .s_axil_wstrb(wstrb[1]),
      .s_axil_wvalid(wvalid[1]),
      .s_axil_wready(wready[1]),
      .s_axil_bresp(bresp[1]),
      .s_axil_bvalid(bvalid[1]),
      .s_axil_bready(bready[1]),
      .s_axil_araddr(araddr[1]),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(arvalid[1]),
      .s_axil_arready(arready[1]),
      .s_axil_rdata(rdata[1]),
      .s_axil_rresp(rresp[1]),
      .s_axil_rvalid(rvalid[1]),
      .s_axil_rready(rready[1]),
      .irq(codec_irq[1])
  );

  // TESTBENCH STATE
  nyk_scenario scenario;
  nyk_channel  channel;
  nyk_channel  return_channel;
  string       out_dir;
  int          errors = 0;
  int          fd_headers;
  int          fd_axi;
  int          fd_resets;
  bit          ready = 1'b0;
  bit          busy[2] = '{1'b0, 1'b0};

  function automatic void fail(string message);
    errors++;
    $display("ERROR [cycle %0d]: %s", cycle, message);
  endfunction

  function automatic logic [79:0] pack_lanes(int lanes[16]);
    logic [79:0] packed_lanes;
    for (int i = 0; i < 16; i++) packed_lanes[5*i+:5] = 5'(lanes[i]);
    return packed_lanes;
  endfunction

  // CODEC RESETS
  // The codecs share the bench's first reset. Later pulses of rst reach the
  // matcher alone, and each codec has its own scripted resets.
  always @(posedge clk) if (!rst) started <= 1'b1;

  assign codec_rst[0] = (rst && !started) || own_rst[0];
  assign codec_rst[1] = (rst && !started) || own_rst[1];

  // START MARK
  int mark_beats = 0;
  always @(posedge clk) begin
    if (rst) begin
      mark_beats <= 0;
    end else if (ready && dm_info_tvalid) begin
      if (dm_info_tuser != (mark_beats == 0)) begin
        fail($sformatf("m_info_tuser %0d on beat %0d of a frame", dm_info_tuser, mark_beats));
      end
      if (dm_info_tready) mark_beats <= dm_info_tlast ? 0 : mark_beats + 1;
    end
  end

  // HEADERS ON THE NEAR LINE
  // A header is found by its alignment word in the last four beats. Its
  // control word follows in two beats and again in two more, and for an
  // announcement both payload beats can be corrupted on the way to the far
  // end, so that the far codec loses that announcement.
  bit [15:0] history[4];
  int        header_beat = -1;
  bit        header_fill;
  bit        corrupt_header = 1'b0;
  int        lose_from;
  int        lose_count;
  int        lost = 0;

  function automatic bit [15:0] near_beat(bit [15:0] beat);
    bit [63:0] align;
    bit [15:0] sent;
    sent = beat;
    align = {history[3], history[2], history[1], history[0]};
    if (align == AlignWord || align == ~AlignWord) begin
      header_beat = 0;
      header_fill = (align != AlignWord);
    end else if (header_beat >= 0) begin
      header_beat++;
    end
    if (header_beat == 0) begin
      corrupt_header = !header_fill && beat[3:0] != beat[7:4] && cycle >= lose_from &&
          lost < lose_count;
      if (corrupt_header) lost++;
      $fdisplay(fd_headers, "%0d %0d %0d %0d %0d %0d", cycle, header_fill, beat[3:0], beat[7:4],
                beat[9:8], corrupt_header);
    end
    if (corrupt_header && (header_beat == 0 || header_beat == 2)) sent = beat ^ 16'h0003;
    if (header_beat >= 3) header_beat = -1;
    for (int k = 0; k < 3; k++) history[k] = history[k+1];
    history[3] = beat;
    return sent;
  endfunction

  // LINE
  // The mapper, the channel and the demapper take one cycle each way.
  always @(posedge clk) begin
    int lanes[16];
    bit [15:0] beat;
    if (!ready || codec_rst[0]) begin
      llr_valid[1] <= 1'b0;
      llr_data[1]  <= '0;
      header_beat = -1;
      corrupt_header = 1'b0;
    end else if (code_valid[0]) begin
      beat = near_beat(code_data[0]);
      channel.beat(beat, lanes);
      llr_valid[1] <= 1'b1;
      llr_data[1]  <= pack_lanes(lanes);
    end else begin
      llr_valid[1] <= 1'b0;
      llr_data[1]  <= '0;
    end

    if (!ready || codec_rst[1] || !code_valid[1]) begin
      llr_valid[0] <= 1'b0;
      llr_data[0]  <= '0;
    end else begin
      return_channel.beat(code_data[1], lanes);
      llr_valid[0] <= 1'b1;
      llr_data[0]  <= pack_lanes(lanes);
    end
  end

  // CODEC FIRMWARE
  // `system.fw <codec> <cycle> write <address> <data>` or `... read <address>`,
  // codec 0 the near end and 1 the far end. Reads are logged with their value.
  task automatic codec_write(int which, bit [11:0] address, bit [31:0] data);
    awaddr[which]  <= address;
    awvalid[which] <= 1'b1;
    wdata[which]   <= data;
    wstrb[which]   <= 4'hF;
    wvalid[which]  <= 1'b1;
    bready[which]  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready[which] || codec_rst[which]);
        awvalid[which] <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready[which] || codec_rst[which]);
        wvalid[which] <= 1'b0;
      end
    join
    while (!bvalid[which] || codec_rst[which]) @(posedge clk);
    if (bresp[which] != 2'd0) fail($sformatf("codec %0d write %03h answered %0d", which,
                                             address, bresp[which]));
    $fdisplay(fd_axi, "%0d %0d W %03h %08h %0d", cycle, which, address, data, bresp[which]);
    @(negedge clk);
    bready[which] = 1'b0;
  endtask

  task automatic codec_read(int which, bit [11:0] address);
    araddr[which]  <= address;
    arvalid[which] <= 1'b1;
    rready[which]  <= 1'b1;
    do @(posedge clk); while (!arready[which] || codec_rst[which]);
    arvalid[which] <= 1'b0;
    while (!rvalid[which] || codec_rst[which]) @(posedge clk);
    $fdisplay(fd_axi, "%0d %0d R %03h %08h %0d", cycle, which, address, rdata[which],
              rresp[which]);
    @(negedge clk);
    rready[which] = 1'b0;
  endtask

  task automatic codec_firmware(int which);
    string ops[$];
    string kind;
    int codec;
    int at;
    int address;
    int data;
    scenario.select("system.fw", ops);
    foreach (ops[k]) begin
      data = 0;
      void'($sscanf(ops[k], "system.fw %d %d %s %h %h", codec, at, kind, address, data));
      if (codec != which) continue;
      while (cycle < at || codec_rst[which] || busy[which]) @(posedge clk);
      busy[which] = 1'b1;
      if (kind == "write") codec_write(which, 12'(address), data);
      else if (kind == "read") codec_read(which, 12'(address));
      else fail($sformatf("unknown codec operation %s", kind));
      busy[which] = 1'b0;
    end
  endtask

  // A codec reset takes the codec's bus in the cycle before it rises, so that
  // no script access is cut by it. Its last cycle presents a write and a read,
  // which must both be taken in the first cycle after it.
  // `system.rst <codec> <cycle> <length> <write address> <write data> <read address>`
  task automatic access_after_codec_reset(int which, bit [11:0] write_address,
                                          bit [31:0] write_data, bit [11:0] read_address);
    bit address_done;
    bit data_done;
    bit write_done;
    bit read_done;
    int waited;
    int handshake;
    awaddr[which]  <= write_address;
    awvalid[which] <= 1'b1;
    wdata[which]   <= write_data;
    wstrb[which]   <= 4'hF;
    wvalid[which]  <= 1'b1;
    bready[which]  <= 1'b1;
    araddr[which]  <= read_address;
    arvalid[which] <= 1'b1;
    rready[which]  <= 1'b1;
    @(posedge clk);
    own_rst[which] <= 1'b0;
    address_done = 1'b0;
    data_done = 1'b0;
    write_done = 1'b0;
    read_done = 1'b0;
    waited = 0;
    handshake = cycle + 1;
    while (!(write_done && read_done) && waited < 64) begin
      @(posedge clk);
      waited++;
      if (waited == 1 && !(awready[which] && wready[which] && arready[which])) begin
        fail($sformatf("codec %0d: an AXI4-Lite ready was low in the first cycle after reset",
                       which));
      end
      if (awvalid[which] && awready[which]) begin
        awvalid[which] <= 1'b0;
        address_done = 1'b1;
      end
      if (wvalid[which] && wready[which]) begin
        wvalid[which] <= 1'b0;
        data_done = 1'b1;
      end
      if (address_done && data_done && bvalid[which] && !write_done) begin
        bready[which] <= 1'b0;
        write_done = 1'b1;
        if (bresp[which] != 2'd0) fail($sformatf("codec %0d write %03h after reset answered %0d",
                                                 which, write_address, bresp[which]));
        $fdisplay(fd_axi, "%0d %0d W %03h %08h %0d", handshake, which, write_address,
                  write_data, bresp[which]);
      end
      if (arvalid[which] && arready[which]) arvalid[which] <= 1'b0;
      if (!arvalid[which] && rvalid[which] && !read_done) begin
        rready[which] <= 1'b0;
        read_done = 1'b1;
        $fdisplay(fd_axi, "%0d %0d R %03h %08h %0d", handshake, which, read_address,
                  rdata[which], rresp[which]);
      end
    end
    if (!(write_done && read_done)) begin
      fail($sformatf("codec %0d: first-cycle AXI4-Lite access not answered", which));
    end
  endtask

  task automatic codec_resets(int which);
    string lines[$];
    int codec;
    int at;
    int length;
    int write_address;
    int write_data;
    int read_address;
    scenario.select("system.rst", lines);
    foreach (lines[k]) begin
      void'($sscanf(lines[k], "system.rst %d %d %d %h %h %h", codec, at, length, write_address,
                    write_data, read_address));
      if (codec != which) continue;
      if (length < 1) $fatal(1, "a codec reset needs at least one cycle");
      while (cycle + 1 < at || busy[which]) @(posedge clk);
      busy[which] = 1'b1;
      own_rst[which] <= 1'b1;
      $fdisplay(fd_resets, "%0d %0d %0d", which, cycle + 1, length);
      repeat (length - 1) @(posedge clk);
      access_after_codec_reset(which, 12'(write_address), write_data, 12'(read_address));
      busy[which] = 1'b0;
    end
  endtask

  // SETUP
  initial begin
    string scenario_path;
    int seed;
    for (int k = 0; k < 2; k++) begin
      awaddr[k] = '0;
      awvalid[k] = 1'b0;
      wdata[k] = '0;
      wstrb[k] = '0;
      wvalid[k] = 1'b0;
      bready[k] = 1'b0;
      araddr[k] = '0;
      arvalid[k] = 1'b0;
      rready[k] = 1'b0;
      llr_valid[k] = 1'b0;
      llr_data[k] = '0;
    end
    scenario = new;
    if (!$value$plusargs("scenario=%s", scenario_path)) scenario_path = "scenario.txt";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!scenario.load(scenario_path)) $fatal(1, "cannot read scenario %s", scenario_path);
    seed = scenario.get_int("seed", 1);
    channel = new(longint'(seed) * 17 + 5);
    return_channel = new(longint'(seed) * 17 + 6);
    channel.gain = 1.75;
    channel.scale = 1.0;
    channel.esn0_db = scenario.get_real("system.esn0", 20.0);
    return_channel.gain = 1.75;
    return_channel.clean = 1'b1;
    lose_from = scenario.get_int("system.lose_from", 0);
    lose_count = scenario.get_int("system.lose_announcements", 0);
    fd_headers = $fopen({out_dir, "/sys_headers.trc"}, "w");
    fd_axi = $fopen({out_dir, "/sys_axi.trc"}, "w");
    fd_resets = $fopen({out_dir, "/sys_resets.trc"}, "w");
    ready = 1'b1;
    fork
      codec_firmware(0);
      codec_firmware(1);
      codec_resets(0);
      codec_resets(1);
    join_none
  end

  final begin
    $fclose(fd_headers);
    $fclose(fd_axi);
    $fclose(fd_resets);
    $display("SYSTEM_RESULT errors=%0d announcements_lost=%0d", errors, lost);
  end

endmodule
