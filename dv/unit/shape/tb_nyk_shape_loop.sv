// Shaped line order in a loop from the encoder line to the receiver, checked against the sent frames.
`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_shape_loop #(
    parameter int LIFT = 32
);

  localparam int INFO_BEATS = 24 * LIFT / 64;
  localparam int INFO_BITS = 24 * LIFT;
  localparam int COLUMN_BEATS = LIFT / 16;
  localparam int SHAPED_BEATS = 28 * COLUMN_BEATS;
  localparam int AMPLITUDE_BITS = 14 * LIFT;
  localparam int SIGN_INFO_BITS = 10 * LIFT;
  localparam logic [63:0] ALIGN_WORD = 64'h4333_BB86_82D8_31EA;
  localparam int TIMEOUT_CYCLES = 4000000;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst = 1'b1;
  int   cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // RUN SETTINGS
  int frames_wanted = 40;
  int magnitude = 7;
  int prior = 3;
  int weak_every = 16;  // amplitude ones sent with magnitude 1, so the prior flips them
  int forced_rate = -1;
  int switch_rate = -1;  // forced rate taken after a third of the frames
  int lose = 0;  // control words of announcing frames sent inverted
  int seed = 1;
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // DUT
  logic [63:0] s_info_tdata = '0;
  logic s_info_tvalid = 1'b0;
  logic s_info_tready;
  logic s_info_tlast = 1'b0;
  logic [15:0] m_code_data;
  logic m_code_valid;
  logic [79:0] s_llr_data = '0;
  logic s_llr_valid = 1'b0;
  logic [63:0] m_info_tdata;
  logic m_info_tvalid;
  logic m_info_tlast;
  logic [8:0] m_info_tuser;
  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic irq;

  nyk_fec #(
      .LIFT(LIFT)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_info_tdata  (s_info_tdata),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tlast  (s_info_tlast),
      .s_info_tuser  (1'b0),
      .m_code_data   (m_code_data),
      .m_code_valid  (m_code_valid),
      .s_llr_data    (s_llr_data),
      .s_llr_valid   (s_llr_valid),
      .m_info_tdata  (m_info_tdata),
      .m_info_tvalid (m_info_tvalid),
      .m_info_tlast  (m_info_tlast),
      .m_info_tuser  (m_info_tuser),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .irq           (irq)
  );

  // AXI4-LITE MASTER
  task automatic axi_write(input logic [11:0] address, input logic [31:0] data);
    @(negedge clk);
    awaddr  = address;
    wdata   = data;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bready  = 1'b1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    do @(posedge clk); while (!bvalid);
    if (bresp != 2'b00) fail($sformatf("write of %03h answered %0d", address, bresp));
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] address, output logic [31:0] data);
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // SOURCE
  logic [INFO_BITS-1:0] sent_frames[$];
  logic [INFO_BITS-1:0] line_frames[$];
  logic [INFO_BITS-1:0] source_frame;
  int source_beat = 0;
  int frames_sent = 0;
  bit source_on = 1'b0;

  function automatic logic [INFO_BITS-1:0] random_frame();
    logic [INFO_BITS-1:0] frame;
    for (int word = 0; word < INFO_BITS / 32; word++) frame[32*word+:32] = $urandom();
    return frame;
  endfunction

  always @(posedge clk) begin
    if (s_info_tvalid && s_info_tready) begin
      if (source_beat == INFO_BEATS - 1) begin
        sent_frames.push_back(source_frame);
        line_frames.push_back(source_frame);
        frames_sent++;
        source_frame = random_frame();
        source_beat  = 0;
      end else begin
        source_beat++;
      end
    end
    s_info_tvalid <= source_on && (frames_sent < frames_wanted);
    s_info_tdata  <= source_frame[64*source_beat+:64];
    s_info_tlast  <= (source_beat == INFO_BEATS - 1);
  end

  // LINE MONITOR AND CHANNEL
  // Frames are followed by their headers. In a data frame the amplitude lanes
  // of the first 28Z/16 payload beats must carry information bits 0..14Z-1 as
  // sent and the sign lanes information bits 14Z..24Z-1 under the scrambler.
  int line_beat = 0;
  int line_length = 8;
  bit line_data = 1'b0;
  int line_frames_checked = 0;
  logic [127:0] line_header;
  logic [INFO_BITS-1:0] line_frame;
  logic [14:0] scrambler_state;
  bit announcing = 1'b0;

  function automatic logic [79:0] channel(input logic [15:0] bits, input logic [15:0] faint);
    logic [79:0] llr;
    for (int lane = 0; lane < 16; lane++) begin
      int value = faint[lane] ? 1 : magnitude;
      llr[5*lane+:5] = bits[lane] ? 5'(-value) : 5'(value);
    end
    return llr;
  endfunction

  always @(posedge clk) begin
    logic [15:0] faint;
    bit inverted;
    logic [15:0] pn;
    int payload;
    faint = '0;
    inverted = 1'b0;
    if (m_code_valid) begin
      payload = line_beat - 8;
      if (line_beat < 8) begin
        line_header[16*line_beat+:16] = m_code_data;
        scrambler_state = 15'h7FFF;
      end
      if (line_beat == 4) announcing = (m_code_data[7:4] != m_code_data[3:0]);
      inverted = (lose != 0) && announcing && (line_beat >= 4) && (line_beat < 8);
      for (int lane = 0; lane < 16; lane++) begin
        pn[lane] = scrambler_state[14] ^ scrambler_state[13];
        if (line_beat >= 8) scrambler_state = {scrambler_state[13:0], pn[lane]};
      end
      if (line_beat == 7) begin
        line_data = (line_header[63:0] == ALIGN_WORD);
        if (!line_data && line_header[63:0] != ~ALIGN_WORD)
          fail("line header is neither data nor fill");
        line_length = 8 + (28 + int'(line_header[67:64])) * COLUMN_BEATS;
        if (line_data) begin
          if (line_frames.size() == 0) fail("data frame on the line with no frame sent");
          else line_frame = line_frames.pop_front();
        end
      end
      if (line_data && line_beat >= 8 && payload < SHAPED_BEATS) begin
        for (int i = 0; i < 8; i++) begin
          int stream_bit;
          stream_bit = 8 * payload + i;
          if (m_code_data[2*i+1] !== line_frame[stream_bit])
            fail($sformatf("amplitude bit %0d of a data frame", stream_bit));
          if (weak_every > 0 && (stream_bit % weak_every == 3) && m_code_data[2*i+1])
            faint[2*i+1] = 1'b1;
          if (stream_bit < SIGN_INFO_BITS &&
              (m_code_data[2*i] ^ pn[2*i]) !== line_frame[AMPLITUDE_BITS+stream_bit])
            fail($sformatf("sign bit %0d of a data frame", stream_bit));
        end
      end
      if (line_data && line_beat == 7 + SHAPED_BEATS) line_frames_checked++;
      line_beat = (line_beat + 1 == line_length) ? 0 : line_beat + 1;
    end
    s_llr_valid <= m_code_valid;
    if (inverted) s_llr_data <= channel(~m_code_data, faint);
    else s_llr_data <= channel(m_code_data, faint);
  end

  // COLUMN WRITE OVERLAPS
  // Cycles in which a standard column of one lane waits behind an amplitude
  // or sign column, which happens while a tentative copy overlaps a frame.
  int waits_behind_shaped = 0;
  int two_lanes_active = 0;
  int need_overlap = 0;

  always @(posedge clk) begin
    if (!rst && (dut.u_sync.standard_wait != 2'b00) &&
        ((dut.u_sync.lane_column & dut.u_sync.lane_amplitude) != 2'b00 ||
         dut.u_sync.lane_sign != 2'b00))
      waits_behind_shaped++;
    if (!rst && dut.u_sync.g_lane[0].u_lane.active_reg && dut.u_sync.g_lane[1].u_lane.active_reg)
      two_lanes_active++;
  end

  // SINK
  logic [INFO_BITS-1:0] received;
  int sink_beat = 0;
  int frames_received = 0;

  always @(posedge clk) begin
    if (!rst && m_info_tvalid) begin
      received[64*sink_beat+:64] = m_info_tdata;
      if (m_info_tlast) begin
        if (sink_beat != INFO_BEATS - 1) fail($sformatf("frame of %0d beats", sink_beat + 1));
        if (m_info_tuser[8]) fail($sformatf("frame %0d flagged uncorrectable", frames_received));
        if (sent_frames.size() == 0) fail("frame delivered that was never sent");
        else if (sent_frames.pop_front() !== received)
          fail($sformatf("frame %0d differs from the one sent", frames_received));
        frames_received++;
        sink_beat = 0;
      end else begin
        sink_beat++;
      end
    end
  end

  // SEQUENCE
  initial begin
    logic [31:0] value;
    void'($value$plusargs("frames=%d", frames_wanted));
    void'($value$plusargs("magnitude=%d", magnitude));
    void'($value$plusargs("prior=%d", prior));
    void'($value$plusargs("weak=%d", weak_every));
    void'($value$plusargs("forced=%d", forced_rate));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("switch=%d", switch_rate));
    void'($value$plusargs("lose=%d", lose));
    void'($value$plusargs("need_overlap=%d", need_overlap));
    void'($urandom(seed));
    source_frame = random_frame();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    axi_write(12'h054, {19'd0, 5'(prior), 7'd0, 1'b1});
    axi_read(12'h054, value);
    if (value !== {19'd0, 5'(prior), 7'd0, 1'b1}) fail($sformatf("SHAPE reads %h", value));
    if (forced_rate >= 0) axi_write(12'h004, {23'd1, 4'(forced_rate), 3'd0, 1'b1});

    // Traffic starts once the receiver is locked, so every frame must arrive.
    do begin
      repeat (50) @(posedge clk);
      axi_read(12'h010, value);
    end while (!value[0] && cycle < TIMEOUT_CYCLES);
    if (!value[0]) fail("no lock");
    $display("locked at cycle %0d", cycle);
    source_on = 1'b1;

    if (switch_rate >= 0) begin
      while (frames_received < frames_wanted / 3 && cycle < TIMEOUT_CYCLES) @(posedge clk);
      axi_write(12'h004, {23'd1, 4'(switch_rate), 3'd0, 1'b1});
    end
    while (frames_received < frames_wanted && cycle < TIMEOUT_CYCLES) @(posedge clk);
    repeat (200) @(posedge clk);

    axi_write(12'h050, 32'h1);
    axi_read(12'h104, value);
    if (value != frames_received) fail($sformatf("FRAMES_DELIVERED %0d", value));
    axi_read(12'h108, value);
    if (value != 0) fail($sformatf("FRAMES_UNCORRECTABLE %0d", value));
    axi_read(12'h118, value);
    if (value != 0) fail($sformatf("CORRECTED_BITS %0d without a wrong channel decision", value));
    axi_read(12'h11C, value);
    if (value == 0) fail("CHECKED_BITS 0");
    axi_read(12'h124, value);
    if (lose == 0 && value != 0) fail($sformatf("CONTROL_WORDS_FAILED %0d", value));
    if (lose != 0 && value == 0) fail("no control word was lost");
    axi_read(12'h128, value);
    if (value != 0) fail($sformatf("HEADERS_MISSED %0d", value));
    axi_read(12'h010, value);
    $display("status %h, sent %0d, received %0d, line frames checked %0d", value, frames_sent,
             frames_received, line_frames_checked);
    $display("cycles with both lanes active %0d, standard columns waiting behind shaped ones %0d",
             two_lanes_active, waits_behind_shaped);
    if (need_overlap != 0 && waits_behind_shaped == 0)
      fail("no standard column waited behind a shaped one");
    if (frames_received != frames_wanted) fail("not every frame was delivered");
    if (line_frames_checked < frames_wanted) fail("not every data frame was checked on the line");
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
