`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_cpr_phase;

  localparam int MAX_CYCLES = 1 << 18;
  localparam int STIM_W = 44;
  localparam int WATCHDOG_SLACK = 1000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic        rst;
  logic [ 3:0] estimate_x;
  logic [ 3:0] estimate_y;
  logic        estimate_valid;
  logic        correction_valid;
  logic [ 1:0] correction_x;
  logic [ 1:0] correction_y;
  logic        loop_enable;
  logic [ 3:0] loop_gain;
  logic        frequency_write;
  logic [21:0] frequency_write_data;
  logic [15:0] phase_x;
  logic [15:0] phase_y;
  logic [ 1:0] quadrant_x;
  logic [ 1:0] quadrant_y;
  logic [21:0] frequency;

  nyk_cpr_phase dut (
      .clk                 (clk),
      .rst                 (rst),
      .estimate_x          (estimate_x),
      .estimate_y          (estimate_y),
      .estimate_valid      (estimate_valid),
      .correction_valid    (correction_valid),
      .correction_x        (correction_x),
      .correction_y        (correction_y),
      .loop_enable         (loop_enable),
      .loop_gain           (loop_gain),
      .frequency_write     (frequency_write),
      .frequency_write_data(frequency_write_data),
      .phase_x             (phase_x),
      .phase_y             (phase_y),
      .quadrant_x          (quadrant_x),
      .quadrant_y          (quadrant_y),
      .frequency           (frequency)
  );

  string data_dir;
  int cycles = 0;
  int now = 0;
  int log_file;
  logic [STIM_W-1:0] stimulus[MAX_CYCLES];
  logic [STIM_W-1:0] word;

  // Inputs of cycle now, changing just after the edge that starts it
  assign word = (now < cycles) ? stimulus[now] : '0;
  assign rst = word[0];
  assign estimate_valid = word[1];
  assign estimate_x = word[5:2];
  assign estimate_y = word[9:6];
  assign correction_valid = word[10];
  assign correction_x = word[12:11];
  assign correction_y = word[14:13];
  assign loop_enable = word[15];
  assign loop_gain = word[19:16];
  assign frequency_write = word[20];
  assign frequency_write_data = word[42:21];

  initial begin
    int file;
    int status;
    if (!$value$plusargs("data=%s", data_dir)) $fatal(1, "no +data=");
    file = $fopen({data_dir, "/params.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open params.txt");
    status = $fscanf(file, "%d\n", cycles);
    $fclose(file);
    if (status != 1 || cycles < 1 || cycles > MAX_CYCLES) $fatal(1, "bad cycle count");
    $readmemh({data_dir, "/stimulus.hex"}, stimulus, 0, cycles - 1);
    log_file = $fopen({data_dir, "/result.txt"}, "w");
    if (log_file == 0) $fatal(1, "cannot open result.txt");
  end

  // Hang guard
  initial begin
    #1;
    repeat (cycles + WATCHDOG_SLACK) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", now);
  end

  // RECORD THE OUTPUTS HELD IN THE ENDING CYCLE
  always @(posedge clk) begin
    $fwrite(log_file, "%0d %04x %04x %0d %0d %06x\n", now, phase_x, phase_y, quadrant_x,
            quadrant_y, frequency);
    if (now + 1 >= cycles) begin
      $fclose(log_file);
      $display("bench finished after %0d cycles", now + 1);
      $finish;
    end
    now <= now + 1;
  end

endmodule
