// Frame store stand-in whose read data is left free.
module nyk_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter ADDR_W = 4
) (
    input  wire              clk,
    input  wire              rd_enable,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_enable,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // Left undriven on purpose; the script turns it into a free input.
  wire [WIDTH-1:0] free_data;
  assign rd_data = free_data;

endmodule
