// Response bound of the AXI4-Lite slave, with free master inputs.
`include "nyk_defs.vh"

module nyk_csr_formal (
    input wire        clk,
    input wire        rst,
    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_awvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_arvalid,
    input wire        s_axil_rready,
    input wire [67:0] status,
    input wire [15:0] estimate,
    input wire [15:0] events,
    input wire [13:0] check_corrected,
    input wire [13:0] check_bits,
    input wire [ 3:0] check_iterations
);

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_bvalid;
  wire        s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        s_axil_rvalid;
  wire        irq;
  wire        cfg_forced;
  wire [ 3:0] cfg_forced_rate;
  wire        cfg_early_stop;
  wire [ 4:0] cfg_hunt_threshold;
  wire [15:0] cfg_lane_class;
  wire [127:0] cfg_threshold;
  wire [15:0] cfg_hysteresis;

  nyk_csr #(
      .LIFT(32)
  ) dut (
      .clk                   (clk),
      .rst                   (rst),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
      .cfg_forced            (cfg_forced),
      .cfg_forced_rate       (cfg_forced_rate),
      .cfg_early_stop        (cfg_early_stop),
      .cfg_hunt_threshold    (cfg_hunt_threshold),
      .cfg_lane_class        (cfg_lane_class),
      .cfg_threshold         (cfg_threshold),
      .cfg_hysteresis        (cfg_hysteresis),
      .rx_locked             (status[0]),
      .rx_rate               (status[4:1]),
      .tx_rate               (status[8:5]),
      .tx_next               (status[12:9]),
      .tx_pending            (status[13]),
      .peer_request          (status[17:14]),
      .our_request           (status[21:18]),
      .estimate              (estimate),
      .estimate_valid        (status[22]),
      .ev_frame_sent         (events[0]),
      .ev_fill_sent          (events[1]),
      .ev_framing_error      (events[2]),
      .ev_cw_failed          (events[3]),
      .ev_header_missed      (events[4]),
      .ev_lock_lost          (events[5]),
      .ev_rx_rate_change     (events[6]),
      .ev_frame_received     (events[7]),
      .ev_fill_received      (events[8]),
      .ev_frame_dropped      (events[9]),
      .ev_frame_stopped      (events[10]),
      .ev_frame_delivered    (events[11]),
      .ev_frame_uncorrectable(events[12]),
      .check_done            (events[13]),
      .check_corrected       (check_corrected),
      .check_bits            (check_bits),
      .check_iterations      (check_iterations)
  );

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // HANDSHAKES
  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire r_take = s_axil_rvalid && s_axil_rready;

  // OPEN REQUESTS
  // A write is paired in the cycle of its later handshake.
  reg aw_unpaired;
  reg w_unpaired;
  reg aw_open;
  reg w_open;
  reg ar_open;
  wire write_paired = (aw_take || aw_unpaired) && (w_take || w_unpaired) && (aw_take || w_take);

  reg [1:0] write_age;
  reg [1:0] read_age;
  reg       bvalid_last;
  reg       rvalid_last;

  always @(posedge clk) begin
    if (rst) begin
      aw_unpaired <= 1'b0;
      w_unpaired  <= 1'b0;
      aw_open     <= 1'b0;
      w_open      <= 1'b0;
      ar_open     <= 1'b0;
      write_age   <= 2'b00;
      read_age    <= 2'b00;
      bvalid_last <= 1'b0;
      rvalid_last <= 1'b0;
    end else begin
      aw_unpaired <= write_paired ? 1'b0 : aw_unpaired || aw_take;
      w_unpaired  <= write_paired ? 1'b0 : w_unpaired || w_take;
      aw_open     <= aw_take || (aw_open && !b_take);
      w_open      <= w_take || (w_open && !b_take);
      ar_open     <= ar_take || (ar_open && !r_take);
      write_age   <= {write_age[0], write_paired};
      read_age    <= {read_age[0], ar_take};
      bvalid_last <= s_axil_bvalid;
      rvalid_last <= s_axil_rvalid;
    end
  end

  // RESPONSE TWO CYCLES AFTER THE REQUEST
  always @(*) begin
    if (!rst) begin
      assert ((s_axil_rvalid && !rvalid_last) == read_age[1]);
      assert ((s_axil_bvalid && !bvalid_last) == write_age[1]);
    end
  end

  // IDLE CHANNEL ACCEPTS AT ONCE
  always @(*) begin
    if (!rst) begin
      assert (ar_open || s_axil_arready);
      assert (aw_open || s_axil_awready);
      assert (w_open || s_axil_wready);
    end
  end

`ifdef RESET_RULES
  // RESET OF THE PORTS
  // The valid outputs and irq are registered, so they must be low only from
  // the first clock edge of a reset. The readies are low in every reset cycle.
  reg rst_last = 1'b0;
  always @(posedge clk) rst_last <= rst;

  always @(*) begin
    if (rst) assert (!s_axil_arready && !s_axil_awready && !s_axil_wready);
    if (rst_last) assert (!s_axil_bvalid && !s_axil_rvalid && !irq);
    if (rst_last && !rst) assert (s_axil_arready && s_axil_awready && s_axil_wready);
  end

  // ACCESSES CUT BY RESET
  // After a reset no response comes before a new access of its channel has
  // been accepted, so an access in flight at the reset is never answered.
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
    end
  end

  // REGISTERS AT THEIR RESET VALUES
  localparam [127:0] THRESHOLD_RESET = {
    16'h0B9E, 16'h0BCD, 16'h0C00, 16'h0C35, 16'h0C6F, 16'h0CAC, 16'h0D12, 16'h0D80
  };

  always @(*) begin
    if (rst_last) begin
      assert (cfg_forced == 1'b0);
      assert (cfg_forced_rate == 4'd8);
      assert (cfg_early_stop == 1'b1);
      assert (cfg_hunt_threshold == 5'd6);
      assert (cfg_lane_class == 16'hAAAA);
      assert (cfg_threshold == THRESHOLD_RESET);
      assert (cfg_hysteresis == 16'h0080);
    end
  end

  // Reads before the first write since reset return the reset values. A
  // read samples its register in the cycle before its answer, and the first
  // write can take effect at the end of the cycle after its pairing.
  reg        untouched;
  reg [ 9:0] read_word;
  reg        expect_known;
  reg [31:0] expect_value;
  reg        reset_known;
  reg [31:0] reset_value;

  always @(*) begin
    reset_known = 1'b1;
    reset_value = 32'd0;
    casez (read_word)
      10'h000: reset_value = 32'h4E59_4B01;
      10'h001: reset_value = 32'h0000_0180;
      10'h002: reset_value = 32'd6;
      10'h003: reset_value = 32'h0000_AAAA;
      10'b00_0000_1???: reset_value = {16'd0, THRESHOLD_RESET[read_word[2:0]*16+:16]};
      10'h010: reset_value = 32'h0000_0080;
      10'h011, 10'h013, 10'h014: reset_value = 32'd0;
      10'b00_0100_????: reset_known = read_word[3:0] != 4'hF;
      default: reset_known = 1'b0;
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
`endif

endmodule
