// Assertions bound into the RAM wrapper.

module nyk_ram_checker #(
    parameter DEPTH = 16,
    parameter ADDR_W = 4
) (
    input wire              clk,
    input wire              rd_enable,
    input wire [ADDR_W-1:0] rd_addr,
    input wire              wr_enable,
    input wire [ADDR_W-1:0] wr_addr
);

  // A depth below 2^ADDR_W leaves addresses with no word behind them. A read
  // there gives X in simulation and any value in the netlist, so no enabled
  // access may reach them.
  localparam [ADDR_W:0] LIMIT = DEPTH;

  // The wrapper has no reset. Every testbench holds reset from the first edge
  // and the design may start from random values, so checking starts at the
  // second edge. armed sits in the antecedent, where it is sampled, because
  // the second simulator reads a disable condition after the edge's updates.
  reg armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_read_in_range :
  assert property (@(posedge clk) armed && rd_enable |-> {1'b0, rd_addr} < LIMIT);

  a_write_in_range :
  assert property (@(posedge clk) armed && wr_enable |-> {1'b0, wr_addr} < LIMIT);

endmodule
