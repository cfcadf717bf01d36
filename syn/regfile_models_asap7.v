// Simulation models of the ASAP7 register files behind the RAM wrapper's macro view.
// The module names are those of the macros, so the file name differs.
/* verilator lint_off DECLFILENAME */

// The read port holds its output while ren_in is low and returns the old word
// when the same word is written in that cycle, as syn/macros.rst assumes. The
// kit's own models drive x instead and OR new data into the old word, so they
// cannot stand in for the macros. A write with an unknown enable or address
// makes the whole array unknown.
module nyk_regfile_model #(
    parameter WIDTH  = 46,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  integer word;

  // WRITE PORT
  always @(posedge wclk) begin
    if (^{wen_in, waddr_in} === 1'bx) begin
      for (word = 0; word < DEPTH; word = word + 1) memory[word] <= {WIDTH{1'bx}};
    end else if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  always @(posedge rclk) begin
    if (ren_in === 1'bx) rdata_out <= {WIDTH{1'bx}};
    else if (ren_in) rdata_out <= memory[raddr_in];
  end

endmodule

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
  nyk_regfile_model #(
      .WIDTH (46),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  nyk_regfile_model #(
      .WIDTH (64),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  nyk_regfile_model #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule
