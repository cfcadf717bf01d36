// Loopback of the distribution matcher: m_info is fed back to s_info and every client bit must return.
`include "nyk_defs.vh"

module tb_nyk_dm_loop;

  localparam int LIFT = `NYK_LIFT;
  localparam int FRAME_BEATS = 24 * LIFT / 64;
  localparam int LATENCY = `NYK_DM_RX_LATENCY;

  // SETTINGS
  int   weight = 0;
  int   cycles = 40000;
  int   period = 456;  // codec frame period, the shortest is 456 cycles
  int   idle_one_in = 8;  // client idle in one cycle of this many, 0 never
  int   seed = 1;
  int   no_wait = 0;  // no fill frame may follow the first data frame

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DESIGN
  logic [63:0] s_data_tdata;
  logic s_data_tvalid;
  logic s_data_tready;
  logic [63:0] m_info_tdata;
  logic m_info_tvalid;
  logic m_info_tready;
  logic m_info_tlast;
  logic [63:0] s_info_tdata;
  logic s_info_tvalid;
  logic s_info_tlast;
  logic [63:0] m_data_tdata;
  logic m_data_tvalid;
  logic m_data_tlast;
  logic [`NYK_DM_USER_W-1:0] m_data_tuser;
  logic [11:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic [11:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic irq;

  nyk_dm dut (
      .clk           (clk),
      .rst           (rst),
      .s_data_tdata  (s_data_tdata),
      .s_data_tvalid (s_data_tvalid),
      .s_data_tready (s_data_tready),
      .m_info_tdata  (m_info_tdata),
      .m_info_tvalid (m_info_tvalid),
      .m_info_tready (m_info_tready),
      .m_info_tlast  (m_info_tlast),
      .s_info_tdata  (s_info_tdata),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tlast  (s_info_tlast),
      .s_info_tuser  (9'd5),
      .m_data_tdata  (m_data_tdata),
      .m_data_tvalid (m_data_tvalid),
      .m_data_tlast  (m_data_tlast),
      .m_data_tuser  (m_data_tuser),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .irq           (irq)
  );

  // CLIENT SOURCE
  // The client starts once both compositions are written.
  bit stream[$];
  logic client_on = 1'b0;
  always @(posedge clk) begin
    if (rst || !client_on) begin
      s_data_tvalid <= 1'b0;
      s_data_tdata  <= '0;
    end else begin
      if (s_data_tvalid && s_data_tready) begin
        for (int i = 0; i < 64; i++) stream.push_back(s_data_tdata[i]);
      end
      if (!s_data_tvalid || s_data_tready) begin
        s_data_tvalid <= (idle_one_in == 0) || (($urandom % idle_one_in) != 0);
        s_data_tdata  <= {$urandom, $urandom};
      end
    end
  end

  // CODEC STAND-IN
  // The stand-in keeps the codec's transmit rules: two information slots
  // filled whenever one is free, a frame start every period cycles, and a
  // data frame only when its last beat was taken at least 200 cycles before
  // the start, else a fill frame. Each data frame is handed back on s_info
  // as one burst at its frame start.
  localparam int LEAD = 200;
  logic [63:0] beats[$];  // frames taken, then the beats of the next
  int held_time[$];  // last beat of each complete frame held
  logic [63:0] replay[$];
  int beat_in = 0;
  int beat_out = FRAME_BEATS;
  int countdown = 4;
  int freed_at = -10;
  int now = 0;
  int frames_sent = 0;
  int data_frames = 0;
  int fills = 0;  // fill frames after the first data frame

  // The slot of the frame being sent is free two cycles after its last cycle.
  // Ready is registered from the state after each edge, so the design and
  // the stand-in see the same value.
  int occupied;

  always @(posedge clk) begin
    if (rst) begin
      beat_in       <= 0;
      beat_out      <= FRAME_BEATS;
      countdown     <= 4;
      s_info_tvalid <= 1'b0;
      s_info_tlast  <= 1'b0;
      m_info_tready <= 1'b0;
      beats.delete();
      held_time.delete();
      replay.delete();
    end else begin
      now <= now + 1;
      if (m_info_tvalid && m_info_tready) begin
        beats.push_back(m_info_tdata);
        if (m_info_tlast) begin
          held_time.push_back(now);
          frames_sent <= frames_sent + 1;
          beat_in <= 0;
        end else begin
          beat_in <= beat_in + 1;
        end
      end

      // Frame starts
      if (countdown == 0) begin
        countdown <= period - 1;
        if (held_time.size() > 0 && held_time[0] + LEAD <= now) begin
          for (int beat = 0; beat < FRAME_BEATS; beat++) replay.push_back(beats.pop_front());
          void'(held_time.pop_front());
          beat_out <= 0;
          freed_at <= now + period - 1;
          data_frames <= data_frames + 1;
        end else if (data_frames > 0) begin
          fills <= fills + 1;
          if (no_wait != 0) $display("fill frame after data frame %0d", data_frames);
        end
      end else begin
        countdown <= countdown - 1;
      end

      occupied = held_time.size() + ((now + 1 < freed_at + 2) ? 1 : 0);
      m_info_tready <= occupied < 2;

      // Replay on s_info
      s_info_tvalid <= beat_out < FRAME_BEATS;
      s_info_tlast  <= beat_out == FRAME_BEATS - 1;
      if (beat_out < FRAME_BEATS) begin
        s_info_tdata <= replay.pop_front();
        beat_out <= beat_out + 1;
      end
    end
  end

  // CLIENT SINK
  int packets = 0;
  int bits_back = 0;
  int errors = 0;

  always @(posedge clk) begin
    if (!rst && m_data_tvalid) begin
      int valid;
      bit expected;
      valid = int'(m_data_tuser[`NYK_DM_USER_VALID]);
      if (m_data_tuser[3:0] != 4'd0) begin
        errors++;
        if (errors < 10) $display("packet %0d flagged, tuser %h", packets, m_data_tuser);
      end
      if (m_data_tuser[`NYK_DM_USER_RATE] != 4'd5) begin
        errors++;
        if (errors < 10) $display("packet %0d rate %0d", packets, m_data_tuser[`NYK_DM_USER_RATE]);
      end
      for (int i = 0; i < valid; i++) begin
        if (stream.size() == 0) begin
          errors++;
          if (errors < 10) $display("packet %0d returns bits never sent", packets);
          break;
        end
        expected = stream.pop_front();
        bits_back++;
        if (m_data_tdata[i] !== expected) begin
          errors++;
          if (errors < 10) $display("packet %0d bit %0d differs", packets, i);
        end
      end
      for (int i = valid; i < 64; i++) begin
        if (m_data_tdata[i] !== 1'b0) begin
          errors++;
          if (errors < 10) $display("packet %0d bit %0d above VALID is set", packets, i);
        end
      end
      if (m_data_tlast) packets++;
    end
  end

  // REGISTERS
  task automatic write_register(input logic [11:0] address, input logic [31:0] value);
    @(posedge clk);
    awaddr  <= address;
    wdata   <= value;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do @(posedge clk); while (!bvalid);
    if (bresp != 2'b00) begin
      errors++;
      $display("write of %h to %h refused", value, address);
    end
  endtask

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    void'($value$plusargs("weight=%d", weight));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("idle_one_in=%d", idle_one_in));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("no_wait=%d", no_wait));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    write_register(12'h008, weight);
    write_register(12'h00C, (8 << 8) | weight);
    client_on <= 1'b1;
    repeat (cycles) @(posedge clk);

    // Frames still in flight at the end are not counted.
    if (data_frames < cycles / period / 2 || packets < data_frames - 2) begin
      errors++;
      $display("too few frames: %0d sent, %0d packets", frames_sent, packets);
    end
    if (no_wait != 0 && fills != 0) begin
      errors++;
      $display("%0d fill frames after the first data frame", fills);
    end
    $display(
        "W %0d: %0d frames sent, %0d data frames, %0d packets, %0d bits back, %0d fills, %0d errors",
        weight, frames_sent, data_frames, packets, bits_back, fills, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
