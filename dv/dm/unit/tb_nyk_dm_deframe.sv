module tb_nyk_dm_deframe;

  parameter LIFT = 256;
  localparam N = LIFT / 2;
  localparam BEAT_W = $clog2(3 * LIFT / 8);

  reg               clk = 1'b0;
  reg               rst;
  reg  [      63:0] s_info_tdata;
  reg               s_info_tvalid;
  reg               s_info_tlast;
  reg  [       8:0] s_info_tuser;
  reg               rx_enable;
  reg  [       6:0] rx_weight;
  reg  [       3:0] rx_guard;
  reg               raw_read_enable;
  reg               raw_read_buffer;
  reg  [BEAT_W-1:0] raw_read_addr;
  reg               buffer_free;
  reg               buffer_index;

  wire              block_valid;
  wire [     N-1:0] block_data;
  wire [       6:0] block_weight;
  wire              store_valid;
  wire              store_buffer;
  wire [       6:0] store_weight;
  wire              abort_valid;
  wire              abort_buffer;
  wire [       4:0] abort_blocks;
  wire              frame_valid;
  wire [       6:0] frame_weight;
  wire              frame_change;
  wire              frame_uncorrectable;
  wire [       3:0] frame_rate;
  wire              frame_buffer;
  wire [      63:0] raw_read_data;
  wire              rx_framing_error;
  wire              rx_frame_begin;
  wire [       6:0] rx_begin_weight;
  wire              rx_busy;

  nyk_dm_deframe #(
      .LIFT(LIFT)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .s_info_tdata       (s_info_tdata),
      .s_info_tvalid      (s_info_tvalid),
      .s_info_tlast       (s_info_tlast),
      .s_info_tuser       (s_info_tuser),
      .rx_enable          (rx_enable),
      .rx_weight          (rx_weight),
      .rx_guard           (rx_guard),
      .block_valid        (block_valid),
      .block_data         (block_data),
      .block_weight       (block_weight),
      .store_valid        (store_valid),
      .store_buffer       (store_buffer),
      .store_weight       (store_weight),
      .abort_valid        (abort_valid),
      .abort_buffer       (abort_buffer),
      .abort_blocks       (abort_blocks),
      .frame_valid        (frame_valid),
      .frame_weight       (frame_weight),
      .frame_change       (frame_change),
      .frame_uncorrectable(frame_uncorrectable),
      .frame_rate         (frame_rate),
      .frame_buffer       (frame_buffer),
      .raw_read_enable    (raw_read_enable),
      .raw_read_buffer    (raw_read_buffer),
      .raw_read_addr      (raw_read_addr),
      .raw_read_data      (raw_read_data),
      .buffer_free        (buffer_free),
      .buffer_index       (buffer_index),
      .rx_framing_error   (rx_framing_error),
      .rx_frame_begin     (rx_frame_begin),
      .rx_begin_weight    (rx_begin_weight),
      .rx_busy            (rx_busy)
  );

  integer stimulus;
  integer trace;
  integer fields;
  integer cycle;
  string  stimulus_path;
  string  trace_path;

  initial begin
    if (!$value$plusargs("stimulus=%s", stimulus_path)) $fatal(1, "no +stimulus");
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace");
    stimulus = $fopen(stimulus_path, "r");
    trace = $fopen(trace_path, "w");
    if (stimulus == 0 || trace == 0) $fatal(1, "cannot open the stimulus or the trace");
    cycle = 0;
    forever begin
      fields = $fscanf(
          stimulus,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst,
          s_info_tvalid,
          s_info_tlast,
          s_info_tuser,
          s_info_tdata,
          rx_enable,
          rx_weight,
          rx_guard,
          buffer_free,
          buffer_index,
          raw_read_enable,
          raw_read_buffer,
          raw_read_addr
      );
      if (fields != 13) break;
      clk = 1'b0;
      #1;
      $fwrite(trace, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", cycle,
              block_valid, block_data, block_weight, store_valid, store_buffer, store_weight,
              abort_valid, abort_buffer, abort_blocks, frame_valid, frame_weight, frame_change,
              frame_uncorrectable, frame_rate, frame_buffer, raw_read_data, rx_framing_error,
              rx_frame_begin, rx_begin_weight, rx_busy);
      clk = 1'b1;
      #1;
      cycle = cycle + 1;
    end
    $fclose(trace);
    $finish;
  end

endmodule
