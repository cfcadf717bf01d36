module nyk_cpr_system_tb;
  import nyk_tb_pkg::*;
  import nyk_cpr_tb_pkg::*;

  // The block bench drives the line, the channel, the recovery and its
  // firmware. Its output goes through the demapper into the codec.
  nyk_cpr_tb bench ();

  // CODEC SIGNALS
  logic [79:0] s_llr_data;
  logic        s_llr_valid;
  logic        s_info_tready;
  logic [15:0] m_code_data;
  logic        m_code_valid;
  logic [63:0] m_info_tdata;
  logic        m_info_tvalid;
  logic        m_info_tlast;
  logic [ 8:0] m_info_tuser;
  logic        s_axil_awready;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        codec_irq;

  nyk_fec #(
      .LIFT(Lift)
  ) codec (
      .clk(bench.clk),
      .rst(bench.rst),
      .s_info_tdata(64'd0),
      .s_info_tvalid(1'b0),
      .s_info_tready(s_info_tready),
      .s_info_tlast(1'b0),
      .s_info_tuser(1'b0),
      .m_code_data(m_code_data),
      .m_code_valid(m_code_valid),
      .s_llr_data(s_llr_data),
      .s_llr_valid(s_llr_valid),
      .m_info_tdata(m_info_tdata),
      .m_info_tvalid(m_info_tvalid),
      .m_info_tlast(m_info_tlast),
      .m_info_tuser(m_info_tuser),
      .s_axil_awaddr(12'd0),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b0),
      .s_axil_araddr(12'd0),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b0),
      .irq(codec_irq)
  );

  // DEMAPPER
  // Combinational, so the codec takes beat c of the recovery's output in
  // cycle c and a frame's stamp is its last input beat plus 64 cycles.
  real demap_esn0 = 100.0;
  real demap_scale = 1.0;
  int  demap_level = 32;

  always_comb begin
    s_llr_valid = bench.m_sym_valid;
    s_llr_data  = bench.m_sym_valid ?
        demap_beat(bench.m_sym_data, demap_level, demap_esn0, demap_scale) : '0;
  end

  // TRACES
  int fd_info;
  int fd_peer;
  int errors = 0;

  always @(posedge bench.clk) begin
    if (bench.setup_done && !bench.finished && m_info_tvalid) begin
      $fdisplay(fd_info, "%0d %016h %0d %03h", bench.cycle, m_info_tdata, m_info_tlast,
                m_info_tuser);
    end
  end

  // The codec's line is valid in every cycle at full size, so a gap in the
  // recovery's output after lock breaks the setup of the test.
  bit output_started = 1'b0;
  always @(posedge bench.clk) begin
    if (bench.setup_done && !bench.finished && !bench.rst) begin
      if (bench.m_sym_valid) output_started <= 1'b1;
      else if (output_started) begin
        errors++;
        $display("ERROR [cycle %0d]: gap in the codec's line", bench.cycle);
      end
    end
  end

  initial begin
    string out_dir;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    wait (bench.setup_done);
    demap_esn0 = bench.scenario.get_real("system.esn0", 100.0);
    demap_scale = bench.scenario.get_real("system.scale", 1.0);
    demap_level = bench.level;
    fd_info = $fopen({out_dir, "/sys_info.trc"}, "w");
    fd_peer = $fopen({out_dir, "/sys_peer_info.trc"}, "w");
    foreach (bench.line.frames[f]) begin
      $fwrite(fd_peer, "%0d", bench.line.frames[f].index);
      for (int w = 0; w < info_beats(Lift); w++) begin
        bit [63:0] word;
        for (int j = 0; j < 64; j++) word[j] = bench.line.frames[f].info[64*w+j];
        $fwrite(fd_peer, " %016h", word);
      end
      $fwrite(fd_peer, "\n");
    end
    $fclose(fd_peer);
  end

  final begin
    $fclose(fd_info);
    $display("SYSTEM_RESULT errors=%0d", errors);
  end

endmodule
