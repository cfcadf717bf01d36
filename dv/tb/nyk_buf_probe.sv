`include "nyk_defs.vh"

module nyk_buf_probe (
    input logic                     clk,
    input logic                     rst,
    input logic [  `NYK_TIME_W-1:0] time_now,
    input logic                     close_valid,
    input logic [`NYK_BUF_ID_W-1:0] close_buffer,
    input logic [  `NYK_RATE_W-1:0] close_rate,
    input logic                     close_fill,
    input logic [  `NYK_TIME_W-1:0] close_stamp,
    input logic                     abort_valid,
    input logic [`NYK_BUF_ID_W-1:0] abort_buffer,
    input logic [ `NYK_BUFFERS-1:0] decode_active,
    input logic [ `NYK_BUFFERS-1:0] decode_start,
    input logic [ `NYK_BUFFERS-1:0] decode_deadline,
    input logic                     decode_done,
    input logic [`NYK_BUF_ID_W-1:0] decode_done_buffer,
    input logic                     decode_done_stopped,
    input logic                     check_start,
    input logic [`NYK_BUF_ID_W-1:0] check_buffer,
    input logic                     ev_frame_dropped,
    input logic                     ev_frame_stopped
);

  // SEGMENT AND CYCLE, COUNTED AS IN THE TESTBENCH
  int   segment = -1;
  int   cycle = 0;
  logic rst_seen = 1'b0;
  int   fd = 0;
  int   active_count;
  int   active_last = 0;

  initial begin
    string out_dir;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    fd = $fopen({out_dir, "/decode.trc"}, "w");
  end

  final if (fd != 0) $fclose(fd);

  always @(posedge clk) begin
    rst_seen <= rst;
    if (rst && !rst_seen) segment <= segment + 1;
    cycle <= rst ? 0 : cycle + 1;
  end

  // BUFFER EVENTS
  always @(posedge clk) begin
    if (!rst && fd != 0) begin
      if (close_valid) begin
        $fdisplay(fd, "close %0d %0d %0d %0d %0d %0d %0d", segment, cycle, time_now, close_buffer,
                  close_rate, close_fill, close_stamp);
      end
      if (abort_valid) $fdisplay(fd, "abort %0d %0d %0d %0d", segment, cycle, time_now, abort_buffer);
      for (int b = 0; b < `NYK_BUFFERS; b++) begin
        if (decode_start[b]) $fdisplay(fd, "start %0d %0d %0d %0d", segment, cycle, time_now, b);
        if (decode_deadline[b]) begin
          $fdisplay(fd, "deadline %0d %0d %0d %0d %0d", segment, cycle, time_now, b,
                    decode_active[b]);
        end
      end
      if (decode_done) begin
        $fdisplay(fd, "done %0d %0d %0d %0d %0d", segment, cycle, time_now, decode_done_buffer,
                  decode_done_stopped);
      end
      if (check_start) $fdisplay(fd, "check %0d %0d %0d %0d", segment, cycle, time_now, check_buffer);
      if (ev_frame_dropped) $fdisplay(fd, "dropped %0d %0d %0d", segment, cycle, time_now);
      if (ev_frame_stopped) $fdisplay(fd, "stopped %0d %0d %0d", segment, cycle, time_now);
      active_count = $countones(decode_active);
      if (active_count != active_last) begin
        $fdisplay(fd, "active %0d %0d %0d %0d", segment, cycle, time_now, active_count);
      end
      active_last <= active_count;
    end
  end

endmodule

bind nyk_buf nyk_buf_probe u_nyk_buf_probe (.*);
