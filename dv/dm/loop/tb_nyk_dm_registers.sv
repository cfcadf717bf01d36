// Register map, refusals, strobes, interrupt and counter snapshot of the distribution matcher.
`include "nyk_defs.vh"

module tb_nyk_dm_registers;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int WEIGHT_MAX = `NYK_LIFT / 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = 4'hF;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic irq;
  logic s_data_tready;
  logic [63:0] m_info_tdata;
  logic m_info_tvalid;
  logic m_info_tlast;
  logic [63:0] m_data_tdata;
  logic m_data_tvalid;
  logic m_data_tlast;
  logic [`NYK_DM_USER_W-1:0] m_data_tuser;

  // The client stays idle, so every cycle with TX_ENABLE set is an underrun.
  nyk_dm dut (
      .clk           (clk),
      .rst           (rst),
      .s_data_tdata  (64'd0),
      .s_data_tvalid (1'b0),
      .s_data_tready (s_data_tready),
      .m_info_tdata  (m_info_tdata),
      .m_info_tvalid (m_info_tvalid),
      .m_info_tready (1'b1),
      .m_info_tlast  (m_info_tlast),
      .s_info_tdata  (64'd0),
      .s_info_tvalid (1'b0),
      .s_info_tlast  (1'b0),
      .s_info_tuser  (9'd0),
      .m_data_tdata  (m_data_tdata),
      .m_data_tvalid (m_data_tvalid),
      .m_data_tlast  (m_data_tlast),
      .m_data_tuser  (m_data_tuser),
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

  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAILED: %s", what);
    end
  endtask

  task automatic write_register(input logic [11:0] address, input logic [31:0] value,
                                input logic [3:0] strobes, input logic [1:0] expected);
    @(posedge clk);
    awaddr  <= address;
    wdata   <= value;
    wstrb   <= strobes;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do @(posedge clk); while (!bvalid);
    check(bresp == expected, $sformatf(
          "write %h to %h strobes %b answered %0d", value, address, strobes, bresp));
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] value,
                               output logic [1:0] response);
    @(posedge clk);
    araddr  <= address;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do @(posedge clk); while (!rvalid);
    value    = rdata;
    response = rresp;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response);
    logic [31:0] value;
    logic [ 1:0] response;
    read_register(address, value, response);
    check(value == expected && response == expected_response, $sformatf(
          "read %h gave %h/%0d, expected %h/%0d",
          address,
          value,
          response,
          expected,
          expected_response
          ));
  endtask

  initial begin
    logic [31:0] value;
    logic [ 1:0] response;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    // RESET VALUES AND THE MAP
    expect_read(12'h000, `NYK_DM_ID_VALUE, OKAY);
    expect_read(12'h004, 32'h3, OKAY);
    expect_read(12'h008, 32'h0, OKAY);
    expect_read(12'h00C, 32'h800, OKAY);
    expect_read(12'h010, 32'h0, OKAY);
    expect_read(12'h018, 32'h0, OKAY);
    expect_read(12'h01C, 32'h0, OKAY);
    expect_read(12'h003, `NYK_DM_ID_VALUE, OKAY);
    expect_read(12'h020, 32'h0, SLVERR);
    expect_read(12'h0FC, 32'h0, SLVERR);
    expect_read(12'h120, 32'h0, SLVERR);
    for (int counter = 0; counter < `NYK_DM_COUNTERS; counter++) begin
      expect_read(12'h100 + 12'(4 * counter), 32'h0, OKAY);
    end

    // TX_COMPOSITION: range check after the strobes are merged
    write_register(12'h008, WEIGHT_MAX + 1, 4'hF, SLVERR);
    expect_read(12'h008, 32'h0, OKAY);
    write_register(12'h008, WEIGHT_MAX, 4'hF, OKAY);
    expect_read(12'h008, WEIGHT_MAX, OKAY);
    write_register(12'h008, WEIGHT_MAX + 1, 4'h0, OKAY);
    write_register(12'h008, 32'hFFFF_FF00 | (WEIGHT_MAX + 1), 4'hE, OKAY);
    expect_read(12'h008, WEIGHT_MAX, OKAY);
    write_register(12'h008, 32'h0000_0080, 4'h1, OKAY);
    expect_read(12'h008, 32'h0, OKAY);

    // RX_COMPOSITION: a W above N/2 refuses the write whole
    write_register(12'h00C, 32'h0000_0300 | (WEIGHT_MAX + 1), 4'hF, SLVERR);
    expect_read(12'h00C, 32'h800, OKAY);
    write_register(12'h00C, 32'h0000_0500 | (WEIGHT_MAX + 1), 4'h2, OKAY);
    expect_read(12'h00C, 32'h500, OKAY);
    write_register(12'h00C, 32'hFFFF_F000 | WEIGHT_MAX, 4'hF, OKAY);
    expect_read(12'h00C, WEIGHT_MAX, OKAY);

    // READ-ONLY AND UNMAPPED WRITES
    write_register(12'h000, 32'h0, 4'hF, SLVERR);
    write_register(12'h010, 32'h0, 4'hF, SLVERR);
    write_register(12'h104, 32'h0, 4'hF, SLVERR);
    write_register(12'h200, 32'h0, 4'hF, SLVERR);
    expect_read(12'h000, `NYK_DM_ID_VALUE, OKAY);

    // UNDERRUN EVENT AND INTERRUPT
    expect_read(12'h014, 32'h4, OKAY);
    check(!irq, "irq high with no event enabled");
    write_register(12'h018, 32'h4, 4'hF, OKAY);
    @(posedge clk);
    check(irq, "irq low with the underrun enabled");
    write_register(12'h004, 32'h2, 4'hF, OKAY);
    write_register(12'h014, 32'h4, 4'hF, OKAY);
    expect_read(12'h014, 32'h0, OKAY);
    @(posedge clk);
    check(!irq, "irq high after the event was cleared");

    // SNAPSHOT AND CLEAR
    write_register(12'h01C, 32'h1, 4'hF, OKAY);
    read_register(12'h108, value, response);
    check(value != 0 && response == OKAY, "TX_UNDERRUNS snapshot is zero");
    $display("TX_UNDERRUNS snapshot %0d", value);
    write_register(12'h01C, 32'h3, 4'hF, OKAY);
    expect_read(12'h108, value, OKAY);
    write_register(12'h01C, 32'h1, 4'hF, OKAY);
    expect_read(12'h108, 32'h0, OKAY);
    expect_read(12'h100, 32'h0, OKAY);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
