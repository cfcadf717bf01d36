// Distribution matcher and dematcher between the client and the codec.
`include "nyk_defs.vh"

module nyk_dm #(
    parameter LIFT = `NYK_LIFT,
    parameter TX_LANES = 12,
    parameter TX_INTERLEAVE = 4,
    parameter RX_LANES = 20,
    parameter RX_INTERLEAVE = 3
) (
    input wire clk,
    input wire rst,

    // CLIENT INPUT
    input  wire [`NYK_INFO_W-1:0] s_data_tdata,
    input  wire                   s_data_tvalid,
    output wire                   s_data_tready,

    // INFORMATION TO THE CODEC
    output wire [`NYK_INFO_W-1:0] m_info_tdata,
    output wire                   m_info_tvalid,
    input  wire                   m_info_tready,
    output wire                   m_info_tlast,
    output wire                   m_info_tuser,

    // INFORMATION FROM THE CODEC
    input wire [ `NYK_INFO_W-1:0] s_info_tdata,
    input wire                    s_info_tvalid,
    input wire                    s_info_tlast,
    input wire [`NYK_TUSER_W-1:0] s_info_tuser,

    // CLIENT OUTPUT
    output wire [   `NYK_INFO_W-1:0] m_data_tdata,
    output wire                      m_data_tvalid,
    output wire                      m_data_tlast,
    output wire [`NYK_DM_USER_W-1:0] m_data_tuser,

    // REGISTERS
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq
);

  localparam N = LIFT / 2;
  localparam FRAME_BEATS = 24 * LIFT / `NYK_INFO_W;
  localparam BEAT_INDEX_W = $clog2(FRAME_BEATS);

  // SETTINGS
  wire                        tx_enable;
  wire [`NYK_DM_WEIGHT_W-1:0] tx_weight;
  wire                        rx_enable;
  wire [`NYK_DM_WEIGHT_W-1:0] rx_weight;
  wire [ `NYK_DM_GUARD_W-1:0] rx_guard;

  // CLIENT INPUT
  wire                        frame_grant;
  wire                        begin_valid;
  wire [`NYK_DM_WEIGHT_W-1:0] begin_weight;
  wire                        raw_valid;
  wire [     `NYK_INFO_W-1:0] raw_data;
  wire                        tx_block_valid;
  wire [               N-1:0] tx_block_data;
  wire [`NYK_DM_WEIGHT_W-1:0] tx_block_weight;
  wire                        tx_block_ready;
  wire                        tx_underrun;

  nyk_dm_in #(
      .LIFT(LIFT)
  ) u_nyk_dm_in (
      .clk          (clk),
      .rst          (rst),
      .s_data_tdata (s_data_tdata),
      .s_data_tvalid(s_data_tvalid),
      .s_data_tready(s_data_tready),
      .tx_enable    (tx_enable),
      .tx_weight    (tx_weight),
      .frame_grant  (frame_grant),
      .begin_valid  (begin_valid),
      .begin_weight (begin_weight),
      .raw_valid    (raw_valid),
      .raw_data     (raw_data),
      .block_valid  (tx_block_valid),
      .block_data   (tx_block_data),
      .block_weight (tx_block_weight),
      .block_ready  (tx_block_ready),
      .tx_underrun  (tx_underrun)
  );

  // MATCHER
  wire         match_valid;
  wire [N-1:0] match_data;

  nyk_dm_match #(
      .LIFT      (LIFT),
      .LANES     (TX_LANES),
      .INTERLEAVE(TX_INTERLEAVE)
  ) u_nyk_dm_match (
      .clk         (clk),
      .rst         (rst),
      .block_valid (tx_block_valid),
      .block_data  (tx_block_data),
      .block_weight(tx_block_weight),
      .block_ready (tx_block_ready),
      .match_valid (match_valid),
      .match_data  (match_data)
  );

  // FRAME BUFFERS
  wire tx_frame_sent;
  wire tx_frame_shaped;

  nyk_dm_frame #(
      .LIFT(LIFT)
  ) u_nyk_dm_frame (
      .clk            (clk),
      .rst            (rst),
      .frame_grant    (frame_grant),
      .begin_valid    (begin_valid),
      .begin_weight   (begin_weight),
      .raw_valid      (raw_valid),
      .raw_data       (raw_data),
      .match_valid    (match_valid),
      .match_data     (match_data),
      .m_info_tdata   (m_info_tdata),
      .m_info_tvalid  (m_info_tvalid),
      .m_info_tready  (m_info_tready),
      .m_info_tlast   (m_info_tlast),
      .m_info_tuser   (m_info_tuser),
      .tx_frame_sent  (tx_frame_sent),
      .tx_frame_shaped(tx_frame_shaped)
  );

  // RECEIVED FRAMES
  wire                        rx_block_valid;
  wire [               N-1:0] rx_block_data;
  wire [`NYK_DM_WEIGHT_W-1:0] rx_block_weight;
  wire                        store_valid;
  wire                        store_buffer;
  wire [`NYK_DM_WEIGHT_W-1:0] store_weight;
  wire                        abort_valid;
  wire                        abort_buffer;
  wire [ `NYK_DM_BLOCK_W-1:0] abort_blocks;
  wire                        frame_valid;
  wire [`NYK_DM_WEIGHT_W-1:0] frame_weight;
  wire                        frame_change;
  wire                        frame_uncorrectable;
  wire [     `NYK_RATE_W-1:0] frame_rate;
  wire                        frame_buffer;
  wire                        raw_read_enable;
  wire                        raw_read_buffer;
  wire [    BEAT_INDEX_W-1:0] raw_read_addr;
  wire [     `NYK_INFO_W-1:0] raw_read_data;
  wire                        buffer_free;
  wire                        buffer_index;
  wire                        rx_framing_error;
  wire                        rx_frame_begin;
  wire [`NYK_DM_WEIGHT_W-1:0] rx_begin_weight;
  wire                        rx_busy;

  nyk_dm_deframe #(
      .LIFT(LIFT)
  ) u_nyk_dm_deframe (
      .clk                (clk),
      .rst                (rst),
      .s_info_tdata       (s_info_tdata),
      .s_info_tvalid      (s_info_tvalid),
      .s_info_tlast       (s_info_tlast),
      .s_info_tuser       (s_info_tuser),
      .rx_enable          (rx_enable),
      .rx_weight          (rx_weight),
      .rx_guard           (rx_guard),
      .block_valid        (rx_block_valid),
      .block_data         (rx_block_data),
      .block_weight       (rx_block_weight),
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

  // DEMATCHER
  wire         result_valid;
  wire [N-1:0] result_data;
  wire         result_weight_error;

  nyk_dm_dematch #(
      .LIFT      (LIFT),
      .LANES     (RX_LANES),
      .INTERLEAVE(RX_INTERLEAVE)
  ) u_nyk_dm_dematch (
      .clk                (clk),
      .rst                (rst),
      .block_valid        (rx_block_valid),
      .block_data         (rx_block_data),
      .block_weight       (rx_block_weight),
      .result_valid       (result_valid),
      .result_data        (result_data),
      .result_weight_error(result_weight_error)
  );

  // CLIENT OUTPUT
  wire                       rx_packet_done;
  wire                       rx_packet_shaped;
  wire                       rx_packet_bad;
  wire [`NYK_DM_BLOCK_W-1:0] rx_packet_weight_errors;

  nyk_dm_out #(
      .LIFT(LIFT)
  ) u_nyk_dm_out (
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
      .result_valid           (result_valid),
      .result_data            (result_data),
      .result_weight_error    (result_weight_error),
      .buffer_free            (buffer_free),
      .buffer_index           (buffer_index),
      .m_data_tdata           (m_data_tdata),
      .m_data_tvalid          (m_data_tvalid),
      .m_data_tlast           (m_data_tlast),
      .m_data_tuser           (m_data_tuser),
      .rx_packet_done         (rx_packet_done),
      .rx_packet_shaped       (rx_packet_shaped),
      .rx_packet_bad          (rx_packet_bad),
      .rx_packet_weight_errors(rx_packet_weight_errors)
  );

  // REGISTERS
  nyk_dm_csr #(
      .LIFT(LIFT)
  ) u_nyk_dm_csr (
      .clk                    (clk),
      .rst                    (rst),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .irq                    (irq),
      .tx_enable              (tx_enable),
      .tx_weight              (tx_weight),
      .rx_enable              (rx_enable),
      .rx_weight              (rx_weight),
      .rx_guard               (rx_guard),
      .tx_frame_sent          (tx_frame_sent),
      .tx_frame_shaped        (tx_frame_shaped),
      .tx_underrun            (tx_underrun),
      .rx_packet_done         (rx_packet_done),
      .rx_packet_shaped       (rx_packet_shaped),
      .rx_packet_bad          (rx_packet_bad),
      .rx_packet_weight_errors(rx_packet_weight_errors),
      .rx_framing_error       (rx_framing_error),
      .rx_frame_begin         (rx_frame_begin),
      .rx_begin_weight        (rx_begin_weight),
      .rx_busy                (rx_busy)
  );

endmodule
