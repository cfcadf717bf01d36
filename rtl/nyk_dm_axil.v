// AXI4-Lite handshake with one write and one read outstanding.
`include "nyk_defs.vh"

module nyk_dm_axil (
    input  wire        clk,
    input  wire        rst,
    // AXI4-Lite
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    // Register side
    output wire        write_execute,
    output wire [ 9:0] write_word,
    output wire [31:0] write_data,
    output wire [ 3:0] write_strobe,
    input  wire        write_error,
    output wire        read_execute,
    output wire [ 9:0] read_word,
    input  wire [31:0] read_value,
    input  wire        read_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // The byte address bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)wire        unused_address = &{1'b0, s_axil_awaddr[1:0], s_axil_araddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE CHANNEL
  reg         aw_held_reg;
  reg  [ 9:0] aw_word_reg;
  reg         w_held_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         bvalid_reg;
  reg  [ 1:0] bresp_reg;

  assign s_axil_awready = !rst && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready = !rst && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp = bresp_reg;

  assign write_execute = aw_held_reg && w_held_reg;
  assign write_word = aw_word_reg;
  assign write_data = w_data_reg;
  assign write_strobe = w_strb_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      aw_word_reg <= 10'd0;
      w_held_reg  <= 1'b0;
      w_data_reg  <= 32'd0;
      w_strb_reg  <= 4'd0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_word_reg <= s_axil_awaddr[11:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (write_execute) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // READ CHANNEL
  reg        ar_held_reg;
  reg [ 9:0] ar_word_reg;
  reg        rvalid_reg;
  reg [31:0] rdata_reg;
  reg [ 1:0] rresp_reg;

  assign s_axil_arready = !rst && !ar_held_reg && !rvalid_reg;
  assign s_axil_rvalid = rvalid_reg && !rst;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign read_execute = ar_held_reg;
  assign read_word = ar_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      ar_held_reg <= 1'b0;
      ar_word_reg <= 10'd0;
      rvalid_reg  <= 1'b0;
      rdata_reg   <= 32'd0;
      rresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_reg <= 1'b1;
        ar_word_reg <= s_axil_araddr[11:2];
      end
      if (ar_held_reg) begin
        ar_held_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        rdata_reg   <= read_error ? 32'd0 : read_value;
        rresp_reg   <= read_error ? RESP_SLVERR : RESP_OKAY;
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

endmodule
