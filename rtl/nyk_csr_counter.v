// Saturating 32-bit event counter with a snapshot register.
`include "nyk_defs.vh"

module nyk_csr_counter #(
    parameter INCREMENT_W = 1
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [INCREMENT_W-1:0] increment,
    input  wire                   snapshot,
    input  wire                   clear,
    output reg  [           31:0] snapshot_value
);

  reg  [31:0] count_reg;
  reg  [31:0] count_next;
  wire [32:0] sum = {1'b0, count_reg} + {{(33 - INCREMENT_W) {1'b0}}, increment};

  // An increment that meets a clear is kept. The snapshot takes the count
  // with this cycle's increment, which the caller registers one cycle ahead of
  // the command.
  always @(*) begin
    if (clear) count_next = {{(32 - INCREMENT_W) {1'b0}}, increment};
    else if (sum[32]) count_next = 32'hFFFF_FFFF;
    else count_next = sum[31:0];
  end

  always @(posedge clk) begin
    if (rst) count_reg <= 32'd0;
    else count_reg <= count_next;
  end

  always @(posedge clk) begin
    if (rst) snapshot_value <= 32'd0;
    else if (snapshot) snapshot_value <= count_next;
  end

endmodule
