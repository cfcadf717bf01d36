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
      .irq                   (),
      .cfg_forced            (),
      .cfg_forced_rate       (),
      .cfg_early_stop        (),
      .cfg_hunt_threshold    (),
      .cfg_lane_class        (),
      .cfg_threshold         (),
      .cfg_hysteresis        (),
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

endmodule
