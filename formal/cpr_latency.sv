// Valid of every stage of the carrier-phase recovery against its input valid.
`include "nyk_defs.vh"

module nyk_cpr_latency_formal (
    input wire                       clk,
    input wire                       rst,
    input wire [`NYK_CPR_BEAT_W-1:0] s_sym_data,
    input wire                       s_sym_valid,
    input wire [               11:0] s_axil_awaddr,
    input wire [                2:0] s_axil_awprot,
    input wire                       s_axil_awvalid,
    input wire [               31:0] s_axil_wdata,
    input wire [                3:0] s_axil_wstrb,
    input wire                       s_axil_wvalid,
    input wire                       s_axil_bready,
    input wire [               11:0] s_axil_araddr,
    input wire [                2:0] s_axil_arprot,
    input wire                       s_axil_arvalid,
    input wire                       s_axil_rready
);

  localparam LATENCY = `NYK_CPR_LATENCY;
  localparam NCO = `NYK_CPR_STAGE_NCO;
  localparam ESTIMATE = `NYK_CPR_STAGE_ESTIMATE;
  localparam ROTATED = `NYK_CPR_STAGE_ROTATED;

  wire [`NYK_CPR_BEAT_W-1:0] m_sym_data;
  wire                       m_sym_valid;
  wire [`NYK_CPR_USER_W-1:0] m_sym_user;

  nyk_cpr dut (
      .clk           (clk),
      .rst           (rst),
      .s_sym_data    (s_sym_data),
      .s_sym_valid   (s_sym_valid),
      .m_sym_data    (m_sym_data),
      .m_sym_valid   (m_sym_valid),
      .m_sym_user    (m_sym_user),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (),
      .s_axil_bresp  (),
      .s_axil_bvalid (),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .s_axil_rvalid (),
      .s_axil_rready (s_axil_rready),
      .irq           ()
  );

  // START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (rst);
  end

  // INPUT VALID HISTORY
  // Entry k holds s_sym_valid of k + 1 cycles ago, and a reset cycle clears
  // every entry, because a beat in flight at a reset is dropped.
  reg [LATENCY-1:0] valid_line;

  always @(posedge clk) begin
    if (rst) valid_line <= {LATENCY{1'b0}};
    else valid_line <= {valid_line[LATENCY-2:0], s_sym_valid};
  end

  // OUTPUT VALID
  always @(*) begin
    if (rst) assert (!m_sym_valid);
    if (started && !rst) assert (m_sym_valid == valid_line[LATENCY-1]);
  end

  // STAGES
  always @(*) begin
    if (started) begin
      assert (dut.nco_valid == valid_line[NCO-1]);
      assert (dut.estimate_valid == valid_line[ESTIMATE-1]);
      assert (dut.estimate_valid_y == valid_line[ESTIMATE-1]);
      assert (dut.rot_valid == valid_line[ROTATED-1]);
    end
  end

endmodule
