// Stimulus for the oscillator, written to a trace that check_nco.py compares.
module tb_nyk_cpr_nco;

  localparam integer CYCLES = 20000;

  reg clk = 1'b0;
  reg rst;
  reg [63:0] s_sym_data;
  reg s_sym_valid;
  reg enable;
  reg [21:0] frequency;
  wire [71:0] nco_data;
  wire nco_valid;
  wire nco_enable;
  integer trace;
  integer cycle;
  integer mode;
  string path;

  always #5 clk = ~clk;

  nyk_cpr_nco dut (
      .clk        (clk),
      .rst        (rst),
      .s_sym_data (s_sym_data),
      .s_sym_valid(s_sym_valid),
      .enable     (enable),
      .frequency  (frequency),
      .nco_data   (nco_data),
      .nco_valid  (nco_valid),
      .nco_enable (nco_enable)
  );

  // Modes: 0 random words and settings, 1 a slow ramp, 2 a quarter turn per pair
  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("trace=%s", path)) path = "trace.txt";
    trace = $fopen(path, "w");
    if (trace == 0) $fatal(1, "cannot open %s", path);
    frequency = 22'd0;
    enable = 1'b1;
    #1;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      rst = (cycle < 3) || (cycle >= 9000 && cycle < 9002) || ($urandom % 3000 == 0);
      s_sym_valid = ($urandom % 4) != 0;
      s_sym_data = {$urandom, $urandom};
      // Full-scale corners, -128 included
      if (cycle % 16 == 5) s_sym_data = 64'h8080_7f80_807f_7f7f;
      if ($urandom % 50 == 0) frequency = (mode == 1) ? 22'h000400 + ($urandom % 64) : $urandom;
      if ($urandom % 40 == 0) enable = ($urandom % 4) != 0;
      if (mode == 2) begin
        rst = cycle < 3;
        s_sym_valid = 1'b1;
        enable = 1'b1;
        frequency = 22'h100000;
      end
      #1;
      $fwrite(trace, "%0d %0d %0d %016h %0d %06h %0d %018h %0d\n", cycle, rst, s_sym_valid,
              s_sym_data, enable, frequency, nco_valid, nco_data, nco_enable);
      @(posedge clk);
      #1;
    end
    $fclose(trace);
    $finish;
  end

endmodule
