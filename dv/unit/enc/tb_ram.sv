// Bench of the RAM wrapper checker: reads and writes up to a chosen last address.
module tb_ram;

  parameter DEPTH = 48;
  parameter ADDR_W = 6;
  parameter LAST_READ = DEPTH - 1;
  parameter LAST_WRITE = DEPTH - 1;

  reg               clk = 1'b0;
  reg               rd_enable = 1'b0;
  reg  [ADDR_W-1:0] rd_addr = {ADDR_W{1'b0}};
  wire [       7:0] rd_data;
  reg               wr_enable = 1'b0;
  reg  [ADDR_W-1:0] wr_addr = {ADDR_W{1'b0}};
  reg  [       7:0] wr_data = 8'd0;

  nyk_ram_1r1w #(
      .WIDTH (8),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk      (clk),
      .rd_enable(rd_enable),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .wr_enable(wr_enable),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data)
  );

  always #1 clk = !clk;

  // Addresses past the last one are driven with the enables low.
  integer address;
  initial begin
    repeat (2) @(negedge clk);
    for (address = 0; address < (1 << ADDR_W); address = address + 1) begin
      wr_enable = (address <= LAST_WRITE);
      wr_addr   = address[ADDR_W-1:0];
      wr_data   = address[7:0];
      rd_enable = (address <= LAST_READ);
      rd_addr   = address[ADDR_W-1:0];
      @(negedge clk);
    end
    wr_enable = 1'b0;
    rd_enable = 1'b0;
    repeat (2) @(negedge clk);
    $display("DONE");
    $finish;
  end

endmodule
