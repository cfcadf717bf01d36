// Saturation, snapshot and clear of the carrier-phase recovery's counters, with free start counts.
`include "nyk_defs.vh"

module nyk_cpr_csr_count_formal (
    input wire                        clk,
    input wire                        rst,
    input wire [                11:0] s_axil_awaddr,
    input wire [                 2:0] s_axil_awprot,
    input wire                        s_axil_awvalid,
    input wire [                31:0] s_axil_wdata,
    input wire [                 3:0] s_axil_wstrb,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_bready,
    input wire [                11:0] s_axil_araddr,
    input wire [                 2:0] s_axil_arprot,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_rready,
    input wire [ `NYK_CPR_FREQ_W-1:0] frequency,
    input wire [`NYK_CPR_PHASE_W-1:0] phase_x,
    input wire [`NYK_CPR_PHASE_W-1:0] phase_y,
    input wire [ `NYK_CPR_QUAD_W-1:0] quadrant_x,
    input wire [ `NYK_CPR_QUAD_W-1:0] quadrant_y,
    input wire [`NYK_CPR_STATE_W-1:0] state,
    input wire [ `NYK_CPR_MISS_W-1:0] misses,
    input wire [     `NYK_RATE_W-1:0] rate,
    input wire [                 7:0] events
);

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_bvalid;
  wire        s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        s_axil_rvalid;

  nyk_cpr_csr dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (),
      .enable              (),
      .loop_enable         (),
      .hunt_enable         (),
      .correct_enable      (),
      .level               (),
      .window              (),
      .loop_gain           (),
      .threshold           (),
      .slip_threshold      (),
      .frequency_write     (),
      .frequency_write_data(),
      .frequency           (frequency),
      .phase_x             (phase_x),
      .phase_y             (phase_y),
      .quadrant_x          (quadrant_x),
      .quadrant_y          (quadrant_y),
      .state               (state),
      .misses              (misses),
      .rate                (rate),
      .event_candidate     (events[0]),
      .event_acquired      (events[1]),
      .event_found         (events[2]),
      .event_missed        (events[3]),
      .event_word_failed   (events[4]),
      .event_slip_x        (events[5]),
      .event_slip_y        (events[6]),
      .event_lock_lost     (events[7])
  );

  localparam COUNTERS = `NYK_CPR_COUNTERS;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [9:0] WORD_COUNTER_CONTROL = `NYK_CPR_REG_COUNTER_CONTROL >> 2;
  localparam [9:0] WORD_COUNTERS = `NYK_CPR_REG_COUNTER_BASE >> 2;

  integer k;

  // START
  // The counters, their snapshots and the registered increments start free.
  // Only the bus is idle, so that the wrapper's handshake records hold.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started)
      assume (!dut.aw_held_reg && !dut.w_held_reg && !dut.bvalid_reg &&
              !dut.ar_held_reg && !dut.rvalid_reg);
  end

  // HANDSHAKES
  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;

  // COUNTER COMMANDS
  // A write is paired in the cycle of its later handshake and executes in the
  // cycle after, which is the cycle of its SNAPSHOT and CLEAR.
  reg aw_unpaired = 1'b0;
  reg w_unpaired = 1'b0;
  reg [9:0] aw_word;
  reg [1:0] w_bits;
  reg w_strobe;
  reg command_valid = 1'b0;
  reg [9:0] command_word;
  reg [1:0] command_bits;

  wire write_paired = (aw_take || aw_unpaired) && (w_take || w_unpaired) && (aw_take || w_take);
  wire [9:0] paired_word = aw_take ? s_axil_awaddr[11:2] : aw_word;
  wire [1:0] paired_bits = w_take ? s_axil_wdata[1:0] & {2{s_axil_wstrb[0]}} : w_bits & {2{w_strobe}};
  wire control_write = !rst && command_valid && command_word == WORD_COUNTER_CONTROL;
  wire snapshot_command = control_write && command_bits[0];
  wire clear_command = control_write && command_bits[1];

  always @(posedge clk) begin
    if (rst) begin
      aw_unpaired   <= 1'b0;
      w_unpaired    <= 1'b0;
      command_valid <= 1'b0;
    end else begin
      aw_unpaired   <= write_paired ? 1'b0 : aw_unpaired || aw_take;
      w_unpaired    <= write_paired ? 1'b0 : w_unpaired || w_take;
      command_valid <= write_paired;
      if (aw_take) aw_word <= s_axil_awaddr[11:2];
      if (w_take) begin
        w_bits   <= s_axil_wdata[1:0];
        w_strobe <= s_axil_wstrb[0];
      end
      if (write_paired) begin
        command_word <= paired_word;
        command_bits <= paired_bits;
      end
    end
  end

  // COUNTER MODEL
  // Counter k at 0x100 + 4k counts event k of the port list. live holds the
  // events of every cycle before the current one, and a snapshot copies it,
  // so an event in the cycle of a snapshot is left out of it. An event in the
  // cycle of a clear is kept.
  reg [31:0] live[0:COUNTERS-1];
  reg [31:0] held[0:COUNTERS-1];
  reg [31:0] live_next[0:COUNTERS-1];

  always @(*) begin
    for (k = 0; k < COUNTERS; k = k + 1) begin
      if (clear_command) live_next[k] = {31'd0, events[k]};
      else if (live[k] == COUNT_MAX) live_next[k] = COUNT_MAX;
      else live_next[k] = live[k] + {31'd0, events[k]};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < COUNTERS; k = k + 1) begin
      if (rst) begin
        live[k] <= 32'd0;
        held[k] <= 32'd0;
      end else begin
        live[k] <= live_next[k];
        if (snapshot_command) held[k] <= live[k];
      end
    end
  end

  // The model starts where the counters start.
  wire [31:0] counter_live[0:COUNTERS-1];
  wire [31:0] counter_held[0:COUNTERS-1];
  genvar g;
  generate
    for (g = 0; g < COUNTERS; g = g + 1) begin : g_probe
      assign counter_live[g] = dut.g_counter[g].event_counter.count_next;
      assign counter_held[g] = dut.g_counter[g].event_counter.snapshot_value;
    end
  endgenerate

  always @(*) begin
    if (!started) begin
      for (k = 0; k < COUNTERS; k = k + 1) begin
        assume (live[k] == counter_live[k]);
        assume (held[k] == counter_held[k]);
      end
    end
  end

  // READS OF THE COUNTERS
  // A read samples its register in the cycle before its answer.
  reg  [ 1:0] read_age = 2'b00;
  reg  [ 9:0] read_word;
  reg         expect_valid;
  reg  [31:0] expect_value;
  wire        read_counter = read_word >= WORD_COUNTERS && read_word < WORD_COUNTERS + COUNTERS;

  always @(posedge clk) begin
    if (rst) begin
      read_age <= 2'b00;
    end else begin
      read_age <= {read_age[0], ar_take};
      if (ar_take) read_word <= s_axil_araddr[11:2];
      expect_valid <= read_counter;
      expect_value <= held[read_word[2:0]];
    end
  end

  always @(*) begin
    if (!rst && read_age[1] && expect_valid) begin
      assert (s_axil_rdata == expect_value);
      assert (s_axil_rresp == 2'b00);
    end
  end

  // LIVE COUNTS AND SNAPSHOTS
  always @(*) begin
    for (k = 0; k < COUNTERS; k = k + 1) begin
      assert (counter_live[k] == live[k]);
      assert (counter_held[k] == held[k]);
    end
  end

  // Full counters stay full
  reg [COUNTERS-1:0] full_last = {COUNTERS{1'b0}};
  always @(posedge clk) begin
    for (k = 0; k < COUNTERS; k = k + 1)
    full_last[k] <= !rst && !clear_command && counter_live[k] == COUNT_MAX;
  end

  always @(*) begin
    for (k = 0; k < COUNTERS; k = k + 1) begin
      if (!rst && full_last[k]) assert (counter_live[k] == COUNT_MAX);
    end
  end

  // INDUCTION STRENGTHENING
  always @(*) begin
    if (!rst) begin
      assert (dut.aw_held_reg == (aw_unpaired || command_valid));
      assert (dut.w_held_reg == (w_unpaired || command_valid));
      if (aw_unpaired) assert (dut.aw_word_reg == aw_word);
      if (w_unpaired) assert (dut.w_data_reg[1:0] == w_bits && dut.w_strb_reg[0] == w_strobe);
      if (command_valid) begin
        assert (dut.aw_word_reg == command_word);
        assert ((dut.w_data_reg[1:0] & {2{dut.w_strb_reg[0]}}) == command_bits);
      end
      assert (dut.ar_held_reg == read_age[0]);
      if (read_age[0]) assert (dut.ar_word_reg == read_word);
    end
  end

endmodule
