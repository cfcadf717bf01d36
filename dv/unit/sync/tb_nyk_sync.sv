`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_sync #(
    parameter int LIFT = 32
);

  localparam int BUFFERS = 4;
  localparam int COLUMNS = 36;
  localparam int MAX_CYCLES = 1 << 20;
  localparam int LLR_W = 5 * LIFT;
  localparam int STIM_W = 81;

  // BUFFER STATES
  typedef enum int {
    FREE,
    FILL,
    HELD
  } state_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [ 79:0] s_llr_data;
  logic         s_llr_valid;
  logic [  4:0] cfg_hunt_threshold;
  logic [ 15:0] time_now;
  logic         fill_start;
  logic         fill_grant;
  logic [  1:0] fill_buffer;
  logic         col_valid;
  logic [  1:0] col_buffer;
  logic [  5:0] col_index;
  logic [LLR_W-1:0] col_llr;
  logic [LIFT-1:0] col_hard;
  logic         close_valid;
  logic [  1:0] close_buffer;
  logic [  3:0] close_rate;
  logic         close_fill;
  logic [ 15:0] close_stamp;
  logic         abort_valid;
  logic [  1:0] abort_buffer;
  logic         rx_locked;
  logic [  3:0] rx_rate;
  logic [  3:0] peer_request;
  logic         ev_cw_failed;
  logic         ev_header_missed;
  logic         ev_lock_lost;
  logic         ev_rx_rate_change;

  nyk_sync #(
      .LIFT(LIFT)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_llr_data        (s_llr_data),
      .s_llr_valid       (s_llr_valid),
      .cfg_hunt_threshold(cfg_hunt_threshold),
      .cfg_shaped        (1'b0),
      .cfg_prior         (5'd0),
      .time_now          (time_now),
      .fill_start        (fill_start),
      .fill_grant        (fill_grant),
      .fill_buffer       (fill_buffer),
      .col_valid         (col_valid),
      .col_buffer        (col_buffer),
      .col_index         (col_index),
      .col_llr           (col_llr),
      .col_hard          (col_hard),
      .close_valid       (close_valid),
      .close_buffer      (close_buffer),
      .close_rate        (close_rate),
      .close_fill        (close_fill),
      .close_stamp       (close_stamp),
      .abort_valid       (abort_valid),
      .abort_buffer      (abort_buffer),
      .rx_locked         (rx_locked),
      .rx_rate           (rx_rate),
      .peer_request      (peer_request),
      .ev_cw_failed      (ev_cw_failed),
      .ev_header_missed  (ev_header_missed),
      .ev_lock_lost      (ev_lock_lost),
      .ev_rx_rate_change (ev_rx_rate_change)
  );

  // STIMULUS
  string data_dir;
  int cycles;
  int threshold;
  logic [STIM_W-1:0] stimulus[MAX_CYCLES];
  int log_file;

  // BUFFER MODEL
  state_t buffer_state[BUFFERS];
  int buffer_free_at[BUFFERS];
  int now;
  int errors;
  logic [3:0] last_status_rate;
  logic [3:0] last_status_peer;
  logic last_status_locked;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, message);
  endtask

  function automatic int latency(input int rate);
    return 2 * (456 + 16 * rate) + 128;
  endfunction

  // Grant answers fill_start in the same cycle, lowest free buffer first
  always_comb begin
    fill_grant  = 1'b0;
    fill_buffer = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (buffer_state[b] == FREE) begin
        fill_grant  = fill_start;
        fill_buffer = 2'(b);
      end
    end
  end

  initial begin
    int file;
    int status;
    if (!$value$plusargs("data=%s", data_dir)) $fatal(1, "no +data=");
    file = $fopen({data_dir, "/params.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open params.txt");
    status = $fscanf(file, "%d %d\n", cycles, threshold);
    $fclose(file);
    if (cycles > MAX_CYCLES) $fatal(1, "stimulus too long");
    $readmemh({data_dir, "/stimulus.hex"}, stimulus, 0, cycles - 1);
    log_file = $fopen({data_dir, "/result.txt"}, "w");
    rst = 1'b1;
    repeat (8) @(posedge clk);
    rst <= 1'b0;
  end

  // LINE AND BUFFER SIDE, ONE STEP PER CYCLE
  always @(posedge clk) begin
    int buffer;
    logic signed [4:0] lane_value;
    if (rst) begin
      now <= 0;
      s_llr_valid <= stimulus[0][80];
      s_llr_data <= stimulus[0][79:0];
      time_now <= '0;
      cfg_hunt_threshold <= 5'(threshold);
      for (int b = 0; b < BUFFERS; b++) buffer_state[b] = FREE;
      last_status_locked = 1'b0;
      last_status_rate = 4'hF;
      last_status_peer = 4'hF;
    end else begin
      // TRANSACTIONS OF THE ENDING CYCLE
      if (fill_start) begin
        if (fill_grant) begin
          if (buffer_state[fill_buffer] != FREE) fail("grant of a buffer that is not free");
          buffer_state[fill_buffer] = FILL;
          $fwrite(log_file, "fill %0d %0d\n", now, fill_buffer);
        end else begin
          $fwrite(log_file, "nogrant %0d\n", now);
        end
      end
      if (col_valid) begin
        if (buffer_state[col_buffer] != FILL)
          fail($sformatf("column write to buffer %0d outside FILL", col_buffer));
        if (int'(col_index) >= COLUMNS) fail($sformatf("column index %0d", col_index));
        for (int i = 0; i < LIFT; i++) begin
          lane_value = col_llr[5*i+:5];
          if (lane_value == -16) fail($sformatf("column %0d lane %0d holds -16", col_index, i));
          // In the standard order the channel decisions are those of the column's LLRs.
          if (col_hard[i] !== (lane_value <= 0))
            fail($sformatf("column %0d lane %0d hard decision %0d", col_index, i, col_hard[i]));
        end
        $fwrite(log_file, "col %0d %0d %0d %h\n", now, col_buffer, col_index, col_llr);
      end
      if (close_valid) begin
        if (buffer_state[close_buffer] != FILL)
          fail($sformatf("close of buffer %0d outside FILL", close_buffer));
        buffer_state[close_buffer] = HELD;
        // Held as nyk_buf would hold it, up to its release time
        buffer_free_at[close_buffer] = now - int'(16'(time_now - close_stamp)) +
            latency(int'(close_rate));
        $fwrite(log_file, "close %0d %0d %0d %0d %0d\n", now, close_buffer, close_rate, close_fill,
                close_stamp);
      end
      if (abort_valid) begin
        if (buffer_state[abort_buffer] != FILL)
          fail($sformatf("abort of buffer %0d outside FILL", abort_buffer));
        buffer_state[abort_buffer] = FREE;
        $fwrite(log_file, "abort %0d %0d\n", now, abort_buffer);
      end
      if (close_valid && abort_valid && close_buffer == abort_buffer) fail("close and abort of one buffer");
      if (ev_cw_failed) $fwrite(log_file, "event %0d cw_failed\n", now);
      if (ev_header_missed) $fwrite(log_file, "event %0d header_missed\n", now);
      if (ev_lock_lost) $fwrite(log_file, "event %0d lock_lost\n", now);
      if (ev_rx_rate_change) $fwrite(log_file, "event %0d rx_rate_change\n", now);
      if (rx_locked !== last_status_locked || rx_rate !== last_status_rate ||
          peer_request !== last_status_peer) begin
        $fwrite(log_file, "status %0d %0d %0d %0d\n", now, rx_locked, rx_rate, peer_request);
        last_status_locked = rx_locked;
        last_status_rate = rx_rate;
        last_status_peer = peer_request;
      end
      for (int b = 0; b < BUFFERS; b++)
        if (buffer_state[b] == HELD && now + 1 >= buffer_free_at[b]) buffer_state[b] = FREE;

      // LINE BEAT OF THE NEW CYCLE
      now <= now + 1;
      time_now <= 16'(now + 1);
      if (now + 1 < cycles) begin
        s_llr_valid <= stimulus[now+1][80];
        s_llr_data  <= stimulus[now+1][79:0];
      end else begin
        s_llr_valid <= 1'b0;
        s_llr_data  <= '0;
      end
      if (now + 1 >= cycles + 400) begin
        for (int b = 0; b < BUFFERS; b++)
          if (buffer_state[b] == FILL) $fwrite(log_file, "open %0d %0d\n", now, b);
        $fwrite(log_file, "summary errors %0d cycles %0d\n", errors, now + 1);
        $fclose(log_file);
        $display("bench finished: %0d errors", errors);
        $finish;
      end
    end
  end

endmodule
