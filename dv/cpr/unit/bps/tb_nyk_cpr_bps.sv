`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_cpr_bps;

  logic                         clk = 1'b0;
  logic                         rst = 1'b1;
  logic [  `NYK_CPR_PAIR_W-1:0] pair_data = '0;
  logic                         pair_valid = 1'b0;
  logic [ `NYK_CPR_LEVEL_W-1:0] level = `NYK_CPR_LEVEL_RESET;
  logic [`NYK_CPR_WINDOW_W-1:0] window = `NYK_CPR_WINDOW_RESET;
  wire  [ `NYK_CPR_INDEX_W-1:0] estimate;
  wire                          estimate_valid;

  always #5 clk = ~clk;

  nyk_cpr_bps dut (
      .clk           (clk),
      .rst           (rst),
      .pair_data     (pair_data),
      .pair_valid    (pair_valid),
      .level         (level),
      .window        (window),
      .estimate      (estimate),
      .estimate_valid(estimate_valid)
  );

  // STIMULUS AND EXPECTED OUTPUTS
  // One line per cycle: the inputs driven in the cycle, then whether the
  // outputs held in the cycle are checked and their expected values.
  string path;
  int file;
  int fields;
  int cycle;
  int passed;
  int failed;
  int reported;
  logic line_rst;
  logic line_valid;
  logic [`NYK_CPR_PAIR_W-1:0] line_data;
  logic [`NYK_CPR_LEVEL_W-1:0] line_level;
  logic [`NYK_CPR_WINDOW_W-1:0] line_window;
  logic check_valid;
  logic expected_valid;
  logic check_estimate;
  logic [`NYK_CPR_INDEX_W-1:0] expected_estimate;

  task automatic compare(input string field, input int seen, input int expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      if (reported < 20) begin
        $display("MISMATCH cycle %0d %s expected %0d seen %0d", cycle, field, expected, seen);
        reported++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus= file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    passed = 0;
    failed = 0;
    reported = 0;
    cycle = 0;
    forever begin
      fields = $fscanf(
          file,
          "%d %d %h %h %h %d %d %d %h\n",
          line_rst,
          line_valid,
          line_data,
          line_level,
          line_window,
          check_valid,
          expected_valid,
          check_estimate,
          expected_estimate
      );
      if (fields == -1) break;
      if (fields != 9) $fatal(1, "bad stimulus line at cycle %0d", cycle);
      @(negedge clk);
      if (check_valid) compare("estimate_valid", int'(estimate_valid), int'(expected_valid));
      if (check_estimate) compare("estimate", int'(estimate), int'(expected_estimate));
      rst = line_rst;
      pair_valid = line_valid;
      pair_data = line_data;
      level = line_level;
      window = line_window;
      cycle++;
    end
    $fclose(file);
    $display("RESULT cycles %0d", cycle);
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
