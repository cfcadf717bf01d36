`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_dm_lanes;

  localparam LIFT = `NYK_LIFT;
  localparam N = LIFT / 2;
  localparam TX_LANES = `NYK_TB_TX_LANES;
  localparam TX_INTERLEAVE = `NYK_TB_TX_INTERLEAVE;
  localparam RX_LANES = `NYK_TB_RX_LANES;
  localparam RX_INTERLEAVE = `NYK_TB_RX_INTERLEAVE;
  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam MAX_BLOCKS = 40000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  // MATCHER
  logic                match_block_valid = 1'b0;
  logic [       N-1:0] match_block_data = '0;
  logic [WEIGHT_W-1:0] match_block_weight = '0;
  wire                 match_block_ready;
  wire                 match_valid;
  wire  [       N-1:0] match_data;

  nyk_dm_match #(
      .LIFT      (LIFT),
      .LANES     (TX_LANES),
      .INTERLEAVE(TX_INTERLEAVE)
  ) u_match (
      .clk         (clk),
      .rst         (rst),
      .block_valid (match_block_valid),
      .block_data  (match_block_data),
      .block_weight(match_block_weight),
      .block_ready (match_block_ready),
      .match_valid (match_valid),
      .match_data  (match_data)
  );

  // DEMATCHER
  logic                dematch_block_valid = 1'b0;
  logic [       N-1:0] dematch_block_data = '0;
  logic [WEIGHT_W-1:0] dematch_block_weight = '0;
  wire                 result_valid;
  wire  [       N-1:0] result_data;
  wire                 result_weight_error;

  nyk_dm_dematch #(
      .LIFT      (LIFT),
      .LANES     (RX_LANES),
      .INTERLEAVE(RX_INTERLEAVE)
  ) u_dematch (
      .clk                (clk),
      .rst                (rst),
      .block_valid        (dematch_block_valid),
      .block_data         (dematch_block_data),
      .block_weight       (dematch_block_weight),
      .result_valid       (result_valid),
      .result_data        (result_data),
      .result_weight_error(result_weight_error)
  );

  // STIMULUS
  // match.txt: earliest cycle, weight and input bits of each matcher block,
  // offered in file order under block_ready. dematch.txt: cycle, weight and
  // received bits of each dematcher block, driven in exactly that cycle.
  // With +loop the dematcher takes the matcher's blocks as they leave, each
  // with the weight it was matched at.
  int                   match_cycle   [0:MAX_BLOCKS-1];
  logic  [WEIGHT_W-1:0] match_weight  [0:MAX_BLOCKS-1];
  logic  [       N-1:0] match_bits    [0:MAX_BLOCKS-1];
  int                   match_total;
  int                   dematch_cycle [0:MAX_BLOCKS-1];
  logic  [WEIGHT_W-1:0] dematch_weight[0:MAX_BLOCKS-1];
  logic  [       N-1:0] dematch_bits  [0:MAX_BLOCKS-1];
  int                   dematch_total;
  int                   reset_cycles;
  int                   reset_at;
  int                   reset_length;
  bit                   loop;
  string                folder;
  int                   log;

  task automatic read_blocks(input string path, output int total, ref int cycles[0:MAX_BLOCKS-1],
                             ref logic [WEIGHT_W-1:0] weights[0:MAX_BLOCKS-1],
                             ref logic [N-1:0] bits[0:MAX_BLOCKS-1]);
    int file;
    int fields;
    int line_cycle;
    int line_weight;
    logic [N-1:0] line_bits;
    total = 0;
    file  = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%d %d %h\n", line_cycle, line_weight, line_bits);
      if (fields != 3) break;
      if (total == MAX_BLOCKS) $fatal(1, "%s has more than %0d blocks", path, MAX_BLOCKS);
      cycles[total]  = line_cycle;
      weights[total] = line_weight[WEIGHT_W-1:0];
      bits[total]    = line_bits;
      total++;
    end
    $fclose(file);
  endtask

  int cycle = 0;
  int match_next = 0;
  int dematch_next = 0;
  int loop_weight_head = 0;
  int loop_weight_tail = 0;
  logic [WEIGHT_W-1:0] loop_weights[0:MAX_BLOCKS-1];
  int match_seen = 0;
  int result_seen = 0;
  int last_activity = 0;
  logic match_block_ready_seen = 1'b0;
  logic in_reset = 1'b1;

  initial begin
    if (!$value$plusargs("data=%s", folder)) $fatal(1, "no +data= folder");
    if (!$value$plusargs("reset=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("reset_length=%d", reset_length)) reset_length = 0;
    loop = $test$plusargs("loop");
    read_blocks({folder, "/match.txt"}, match_total, match_cycle, match_weight, match_bits);
    if (!loop)
      read_blocks({folder, "/dematch.txt"}, dematch_total, dematch_cycle, dematch_weight,
                  dematch_bits);
    else dematch_total = 0;
    log = $fopen({folder, "/trace.txt"}, "w");
    if (log == 0) $fatal(1, "cannot write the trace");
    $fdisplay(log, "P %0d %0d %0d %0d %0d", LIFT, TX_LANES, TX_INTERLEAVE, RX_LANES, RX_INTERLEAVE);
  end

  // Inputs change just after the rising edge, and everything the DUT shows
  // is recorded just before the next one.
  always @(posedge clk) begin
    #1;
    cycle++;
    in_reset = (cycle < reset_cycles) || (cycle >= reset_at && cycle < reset_at + reset_length);
    rst <= in_reset;

    if (match_block_valid && match_block_ready_seen) match_next++;
    if (match_next < match_total && cycle >= match_cycle[match_next] && !in_reset) begin
      match_block_valid  <= 1'b1;
      match_block_data   <= match_bits[match_next];
      match_block_weight <= match_weight[match_next];
    end else begin
      match_block_valid  <= 1'b0;
      match_block_data   <= '0;
      match_block_weight <= '0;
    end

    if (!loop && dematch_next < dematch_total && cycle > dematch_cycle[dematch_next])
      $fatal(1, "dematch.txt is not in cycle order at block %0d", dematch_next);
    if (loop) begin
      dematch_block_valid  <= match_valid;
      dematch_block_data   <= match_data;
      dematch_block_weight <= match_valid ? loop_weights[loop_weight_head] : '0;
      if (match_valid) loop_weight_head++;
    end else if (dematch_next < dematch_total && cycle == dematch_cycle[dematch_next]) begin
      dematch_block_valid  <= 1'b1;
      dematch_block_data   <= dematch_bits[dematch_next];
      dematch_block_weight <= dematch_weight[dematch_next];
      dematch_next++;
    end else begin
      dematch_block_valid  <= 1'b0;
      dematch_block_data   <= '0;
      dematch_block_weight <= '0;
    end
  end

  always @(negedge clk) begin
    match_block_ready_seen = match_block_ready;
    if (!rst) begin
      if (match_block_valid && match_block_ready) begin
        $fdisplay(log, "H %0d", cycle);
        loop_weights[loop_weight_tail] = match_block_weight;
        loop_weight_tail++;
        last_activity = cycle;
      end
      for (int lane = 0; lane < TX_LANES; lane++) begin
        if (u_match.start_valid[lane]) $fdisplay(log, "S %0d %0d", cycle, lane);
      end
      if (match_valid) begin
        $fdisplay(log, "M %0d %h", cycle, match_data);
        match_seen++;
        last_activity = cycle;
      end
      if (dematch_block_valid) begin
        $fdisplay(log, "D %0d %0d %h", cycle, dematch_block_weight, dematch_block_data);
        last_activity = cycle;
      end
      for (int lane = 0; lane < RX_LANES; lane++) begin
        if (u_dematch.start_valid[lane])
          $fdisplay(log, "T %0d %0d %0d", cycle, lane, u_dematch.start_wait);
      end
      if (!u_dematch.queue_ready && dematch_block_valid) $fdisplay(log, "X %0d refused", cycle);
      if (result_valid) begin
        $fdisplay(log, "R %0d %0d %h", cycle, result_weight_error, result_data);
        result_seen++;
        last_activity = cycle;
      end
    end
    if (cycle > reset_cycles && match_next >= match_total && (loop || dematch_next >= dematch_total) &&
        cycle - last_activity > 8 * N * (TX_INTERLEAVE + RX_INTERLEAVE) + 400) begin
      $fdisplay(log, "END %0d %0d %0d", cycle, match_seen, result_seen);
      $fclose(log);
      $finish;
    end
  end

endmodule
