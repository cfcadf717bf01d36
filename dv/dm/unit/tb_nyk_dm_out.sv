module tb_nyk_dm_out;

  parameter LIFT = 256;
  localparam N = LIFT / 2;
  localparam BEAT_W = $clog2(3 * LIFT / 8);

  reg               clk = 1'b0;
  reg               rst;
  reg               store_valid;
  reg               store_buffer;
  reg  [       6:0] store_weight;
  reg               abort_valid;
  reg               abort_buffer;
  reg  [       4:0] abort_blocks;
  reg               frame_valid;
  reg  [       6:0] frame_weight;
  reg               frame_change;
  reg               frame_uncorrectable;
  reg  [       3:0] frame_rate;
  reg               frame_buffer;
  reg               result_valid;
  reg  [     N-1:0] result_data;
  reg               result_weight_error;
  reg               memory_write;
  reg               memory_buffer;
  reg  [BEAT_W-1:0] memory_addr;
  reg  [      63:0] memory_data;
  reg  [      63:0] raw_read_data;

  wire              raw_read_enable;
  wire              raw_read_buffer;
  wire [BEAT_W-1:0] raw_read_addr;
  wire              buffer_free;
  wire              buffer_index;
  wire [      63:0] m_data_tdata;
  wire              m_data_tvalid;
  wire              m_data_tlast;
  wire [      14:0] m_data_tuser;
  wire              rx_packet_done;
  wire              rx_packet_shaped;
  wire              rx_packet_bad;
  wire [       4:0] rx_packet_weight_errors;

  nyk_dm_out #(
      .LIFT(LIFT)
  ) dut (
      .clk                    (clk),
      .rst                    (rst),
      .store_valid            (store_valid),
      .store_buffer           (store_buffer),
      .store_weight           (store_weight),
      .abort_valid            (abort_valid),
      .abort_buffer           (abort_buffer),
      .abort_blocks           (abort_blocks),
      .frame_valid            (frame_valid),
      .frame_weight           (frame_weight),
      .frame_change           (frame_change),
      .frame_uncorrectable    (frame_uncorrectable),
      .frame_rate             (frame_rate),
      .frame_buffer           (frame_buffer),
      .raw_read_enable        (raw_read_enable),
      .raw_read_buffer        (raw_read_buffer),
      .raw_read_addr          (raw_read_addr),
      .raw_read_data          (raw_read_data),
      .buffer_free            (buffer_free),
      .buffer_index           (buffer_index),
      .result_valid           (result_valid),
      .result_data            (result_data),
      .result_weight_error    (result_weight_error),
      .m_data_tdata           (m_data_tdata),
      .m_data_tvalid          (m_data_tvalid),
      .m_data_tlast           (m_data_tlast),
      .m_data_tuser           (m_data_tuser),
      .rx_packet_done         (rx_packet_done),
      .rx_packet_shaped       (rx_packet_shaped),
      .rx_packet_bad          (rx_packet_bad),
      .rx_packet_weight_errors(rx_packet_weight_errors)
  );

  // FRAME BUFFERS OF THE DEFRAMER
  reg [63:0] memory[0:(2<<BEAT_W)-1];

  always @(posedge clk) begin
    if (memory_write) memory[{memory_buffer, memory_addr}] <= memory_data;
    if (raw_read_enable) raw_read_data <= memory[{raw_read_buffer, raw_read_addr}];
  end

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
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst,
          store_valid,
          store_buffer,
          store_weight,
          abort_valid,
          abort_buffer,
          abort_blocks,
          frame_valid,
          frame_weight,
          frame_change,
          frame_uncorrectable,
          frame_rate,
          frame_buffer,
          result_valid,
          result_data,
          result_weight_error,
          memory_write,
          memory_buffer,
          memory_addr,
          memory_data
      );
      if (fields != 20) break;
      clk = 1'b0;
      #1;
      $fwrite(trace, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h\n", cycle, m_data_tvalid,
              m_data_tlast, m_data_tuser, m_data_tdata, rx_packet_done, rx_packet_shaped,
              rx_packet_bad, rx_packet_weight_errors, buffer_free, buffer_index, raw_read_enable,
              raw_read_buffer, raw_read_addr);
      clk = 1'b1;
      #1;
      cycle = cycle + 1;
    end
    $fclose(trace);
    $finish;
  end

endmodule
