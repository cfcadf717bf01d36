`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_est #(
    parameter int LIFT = 256
);

  localparam int MAX_CYCLES = 1 << 18;
  localparam int STIM_W = 244;
  localparam int WATCHDOG_SLACK = 1000;

  // STIMULUS FIELDS
  localparam int RST_BIT = 0;
  localparam int VALID_BIT = 1;
  localparam int FRAME_END_BIT = 2;
  localparam int LOCKED_BIT = 3;
  localparam int DATA_LSB = 4;
  localparam int LANE_CLASS_LSB = 84;
  localparam int THRESHOLD_LSB = 100;
  localparam int HYSTERESIS_LSB = 228;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic         rst;
  logic [ 79:0] s_llr_data;
  logic         s_llr_valid;
  logic         frame_end;
  logic         rx_locked;
  logic [ 15:0] cfg_lane_class;
  logic [127:0] cfg_threshold;
  logic [ 15:0] cfg_hysteresis;
  logic [  3:0] our_request;
  logic [ 15:0] estimate;
  logic         estimate_valid;
  logic         estimate_update;

  nyk_est #(
      .LIFT(LIFT)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_llr_data    (s_llr_data),
      .s_llr_valid   (s_llr_valid),
      .frame_end     (frame_end),
      .rx_locked     (rx_locked),
      .cfg_lane_class(cfg_lane_class),
      .cfg_threshold (cfg_threshold),
      .cfg_hysteresis(cfg_hysteresis),
      .cfg_shaped(1'b0),
      .cfg_shape_offset(16'd0),
      .our_request   (our_request),
      .estimate      (estimate),
      .estimate_valid(estimate_valid)
  );

  // The update strobe is internal to the unit.
  assign estimate_update = dut.update_reg;

  string data_dir;
  int cycles = 0;
  int now = 0;
  int log_file;
  logic [STIM_W-1:0] stimulus[MAX_CYCLES];
  logic [STIM_W-1:0] word;
  logic [21:0] outputs;
  logic [21:0] last_outputs;

  // Inputs of cycle now, changing just after the edge that starts it
  assign word = (now < cycles) ? stimulus[now] : '0;
  assign rst = word[RST_BIT];
  assign s_llr_valid = word[VALID_BIT];
  assign frame_end = word[FRAME_END_BIT];
  assign rx_locked = word[LOCKED_BIT];
  assign s_llr_data = word[DATA_LSB+:80];
  assign cfg_lane_class = word[LANE_CLASS_LSB+:16];
  assign cfg_threshold = word[THRESHOLD_LSB+:128];
  assign cfg_hysteresis = word[HYSTERESIS_LSB+:16];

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

  // Hang guard: the replay must finish in a fixed number of cycles
  initial begin
    #1;
    repeat (cycles + WATCHDOG_SLACK) @(posedge clk);
    $display("ERROR watchdog expired at cycle %0d", now);
    $fatal(1, "watchdog");
  end

  // RECORD THE ENDING CYCLE AND STEP
  always @(posedge clk) begin
    outputs = {estimate_update, estimate_valid, our_request, estimate};
    if (now == 1 || (now > 1 && (outputs !== last_outputs || estimate_update !== 1'b0))) begin
      $fwrite(log_file, "o %0d %0d %0d %0d %0d\n", now, estimate_update, estimate_valid,
              our_request, estimate);
      if ($isunknown(outputs)) $fwrite(log_file, "unknown %0d\n", now);
    end
    last_outputs = outputs;
    if (now + 1 >= cycles) begin
      $fwrite(log_file, "summary cycles %0d\n", now + 1);
      $fclose(log_file);
      $display("bench finished after %0d cycles", now + 1);
      $finish;
    end
    now <= now + 1;
  end

endmodule
