// Reset values, reset readies and accesses cut by reset at the carrier-phase recovery's registers.
`include "nyk_defs.vh"

module nyk_cpr_csr_reset_formal (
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

  wire                            s_axil_awready;
  wire                            s_axil_wready;
  wire [                     1:0] s_axil_bresp;
  wire                            s_axil_bvalid;
  wire                            s_axil_arready;
  wire [                    31:0] s_axil_rdata;
  wire [                     1:0] s_axil_rresp;
  wire                            s_axil_rvalid;
  wire                            irq;
  wire                            enable;
  wire                            loop_enable;
  wire                            hunt_enable;
  wire                            correct_enable;
  wire [    `NYK_CPR_LEVEL_W-1:0] level;
  wire [   `NYK_CPR_WINDOW_W-1:0] window;
  wire [     `NYK_CPR_GAIN_W-1:0] loop_gain;
  wire [`NYK_CPR_THRESHOLD_W-1:0] threshold;
  wire [`NYK_CPR_THRESHOLD_W-1:0] slip_threshold;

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
      .irq                 (irq),
      .enable              (enable),
      .loop_enable         (loop_enable),
      .hunt_enable         (hunt_enable),
      .correct_enable      (correct_enable),
      .level               (level),
      .window              (window),
      .loop_gain           (loop_gain),
      .threshold           (threshold),
      .slip_threshold      (slip_threshold),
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
  localparam [9:0] WORD_COUNTERS = `NYK_CPR_REG_COUNTER_BASE >> 2;

  integer k;

  // RESET FIRST
  // rst is free after the first cycle, so a reset can come in any state of
  // the bus.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // HANDSHAKES
  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;

  reg aw_unpaired;
  reg w_unpaired;
  wire write_paired = (aw_take || aw_unpaired) && (w_take || w_unpaired) && (aw_take || w_take);
  reg [1:0] read_age;

  always @(posedge clk) begin
    if (rst) begin
      aw_unpaired <= 1'b0;
      w_unpaired  <= 1'b0;
      read_age    <= 2'b00;
    end else begin
      aw_unpaired <= write_paired ? 1'b0 : aw_unpaired || aw_take;
      w_unpaired  <= write_paired ? 1'b0 : w_unpaired || w_take;
      read_age    <= {read_age[0], ar_take};
    end
  end

  // PORTS IN RESET
  // No transfer is accepted and no response or irq is shown in a reset
  // cycle. The first cycle after it accepts on every channel.
  reg rst_last = 1'b0;
  always @(posedge clk) rst_last <= rst;

  always @(*) begin
    if (rst) begin
      assert (!s_axil_arready && !s_axil_awready && !s_axil_wready);
      assert (!s_axil_bvalid && !s_axil_rvalid && !irq);
    end
    if (rst_last && !rst) assert (s_axil_arready && s_axil_awready && s_axil_wready);
  end

  // ACCESSES CUT BY RESET
  // After a reset no response comes before a new access of its channel has
  // been accepted, so an access in flight at the reset is never answered,
  // and half a write held at the reset is never paired after it.
  reg read_quiet;
  reg write_quiet;

  always @(posedge clk) begin
    if (rst) begin
      read_quiet  <= 1'b1;
      write_quiet <= 1'b1;
    end else begin
      if (ar_take) read_quiet <= 1'b0;
      if (write_paired) write_quiet <= 1'b0;
    end
  end

  always @(*) begin
    if (!rst) begin
      if (read_quiet) assert (!s_axil_rvalid);
      if (write_quiet) assert (!s_axil_bvalid);
      if (write_quiet) assert (dut.aw_held_reg == aw_unpaired && dut.w_held_reg == w_unpaired);
    end
  end

  // REGISTERS AT THEIR RESET VALUES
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
    if (rst_last) begin
      assert ({correct_enable, hunt_enable, loop_enable, enable} == `NYK_CPR_CONTROL_RESET);
      assert (level == `NYK_CPR_LEVEL_RESET);
      assert (window == `NYK_CPR_WINDOW_RESET);
      assert (loop_gain == `NYK_CPR_GAIN_RESET);
      assert (threshold == `NYK_CPR_THRESHOLD_RESET);
      assert (slip_threshold == `NYK_CPR_SLIP_THRESHOLD_RESET);
      assert (dut.irq_enable_reg == {`NYK_CPR_EVENTS{1'b0}});
      assert (dut.irq_status_reg == {`NYK_CPR_EVENTS{1'b0}});
      assert (dut.state_reg == `NYK_CPR_STATE_HUNT);
      assert (dut.misses_reg == {`NYK_CPR_MISS_W{1'b0}});
      assert (dut.rate_reg == `NYK_RATE_RESET);
      for (k = 0; k < COUNTERS; k = k + 1) begin
        assert (counter_live[k] == 32'd0);
        assert (counter_held[k] == 32'd0);
      end
    end
  end

  // READS BEFORE THE FIRST WRITE
  // A read samples its register in the cycle before its answer, and the
  // first write can take effect at the end of the cycle after its pairing.
  // FREQUENCY, STATUS, PHASE and IRQ_STATUS follow their inputs and are left
  // out.
  reg        untouched;
  reg [ 9:0] read_word;
  reg        expect_known;
  reg [31:0] expect_value;
  reg        reset_known;
  reg [31:0] reset_value;

  always @(*) begin
    reset_known = 1'b1;
    reset_value = 32'd0;
    case (read_word)
      `NYK_CPR_REG_ID >> 2: reset_value = `NYK_CPR_ID;
      `NYK_CPR_REG_CONTROL >> 2: reset_value = 32'h0000_000F;
      `NYK_CPR_REG_LEVEL >> 2: reset_value = 32'd32;
      `NYK_CPR_REG_WINDOW >> 2: reset_value = 32'd8;
      `NYK_CPR_REG_LOOP_GAIN >> 2: reset_value = 32'd4;
      `NYK_CPR_REG_HEADER_CONFIG >> 2: reset_value = 32'h0000_0406;
      `NYK_CPR_REG_IRQ_ENABLE >> 2, `NYK_CPR_REG_COUNTER_CONTROL >> 2: reset_value = 32'd0;
      default: reset_known = read_word >= WORD_COUNTERS && read_word < WORD_COUNTERS + COUNTERS;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      untouched    <= 1'b1;
      expect_known <= 1'b0;
    end else begin
      if (write_paired) untouched <= 1'b0;
      if (ar_take) read_word <= s_axil_araddr[11:2];
      expect_known <= read_age[0] && untouched && reset_known;
      expect_value <= reset_value;
    end
  end

  always @(*) begin
    if (!rst && read_age[1] && expect_known) begin
      assert (s_axil_rdata == expect_value);
      assert (s_axil_rresp == 2'b00);
    end
  end

endmodule
