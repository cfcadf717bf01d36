// Top level of the codec and framer.
`include "nyk_defs.vh"

module nyk_fec #(
    parameter LIFT = `NYK_LIFT
) (
    input wire clk,
    input wire rst,

    // INFORMATION INPUT
    input wire [`NYK_INFO_W-1:0] s_info_tdata,
    input wire s_info_tvalid,
    output wire s_info_tready,
    input wire s_info_tlast,
    input wire s_info_tuser,

    // LINE OUTPUT
    output wire [`NYK_LINE_W-1:0] m_code_data,
    output wire m_code_valid,

    // LLR INPUT
    input wire [`NYK_LLR_BUS_W-1:0] s_llr_data,
    input wire s_llr_valid,

    // INFORMATION OUTPUT
    output wire [`NYK_INFO_W-1:0] m_info_tdata,
    output wire m_info_tvalid,
    output wire m_info_tlast,
    output wire [`NYK_TUSER_W-1:0] m_info_tuser,

    // REGISTERS
    input wire [11:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire irq
);

  localparam HUNT_W = 5;
  localparam ESTIMATE_W = `NYK_ESTIMATE_W;
  localparam CHECK_COUNT_W = 14;

  // ENCODER
  wire [`NYK_RATE_W-1:0] tx_rate;
  wire [`NYK_RATE_W-1:0] tx_next;
  wire tx_pending;
  wire ev_frame_sent;
  wire ev_fill_sent;
  wire ev_framing_error;

  // SYNC
  wire fill_start;
  wire col_valid;
  wire [`NYK_BUF_ID_W-1:0] col_buffer;
  wire [`NYK_COL_W-1:0] col_index;
  wire [LIFT*`NYK_LLR_W-1:0] col_llr;
  wire [LIFT-1:0] col_hard;
  wire close_valid;
  wire [`NYK_BUF_ID_W-1:0] close_buffer;
  wire [`NYK_RATE_W-1:0] close_rate;
  wire close_fill;
  wire [`NYK_TIME_W-1:0] close_stamp;
  wire abort_valid;
  wire [`NYK_BUF_ID_W-1:0] abort_buffer;
  wire rx_locked;
  wire [`NYK_RATE_W-1:0] rx_rate;
  wire [`NYK_RATE_W-1:0] peer_request;
  wire ev_cw_failed;
  wire ev_header_missed;
  wire ev_lock_lost;
  wire ev_rx_rate_change;

  // BUFFERS
  wire [`NYK_TIME_W-1:0] time_now;
  wire fill_grant;
  wire [`NYK_BUF_ID_W-1:0] fill_buffer;
  wire [`NYK_BUFFERS-1:0] decode_active;
  wire [`NYK_BUFFERS-1:0] decode_start;
  wire [`NYK_BUFFERS*`NYK_RATE_W-1:0] decode_rate;
  wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_slot;
  wire [`NYK_BUFFERS*`NYK_SLOT_W-1:0] decode_age;
  wire [`NYK_BUFFERS-1:0] decode_deadline;
  wire [`NYK_POST_W*LIFT-1:0] dec_rd_post_a;
  wire [`NYK_POST_W*LIFT-1:0] dec_rd_post_b;
  wire check_start;
  wire [`NYK_BUF_ID_W-1:0] check_buffer;
  wire [`NYK_RATE_W-1:0] check_rate;
  wire [`NYK_POST_W*LIFT-1:0] chk_rd_post_a;
  wire [`NYK_POST_W*LIFT-1:0] chk_rd_post_b;
  wire [LIFT-1:0] chk_rd_hard_a;
  wire [LIFT-1:0] chk_rd_hard_b;
  wire release_start;
  wire [`NYK_BUF_ID_W-1:0] release_buffer;
  wire [`NYK_RATE_W-1:0] release_rate;
  wire release_fill;
  wire [`NYK_POST_W*LIFT-1:0] out_rd_post;
  wire ev_frame_received;
  wire ev_fill_received;
  wire ev_frame_dropped;
  wire ev_frame_stopped;

  // DECODER
  wire decode_done;
  wire [`NYK_BUF_ID_W-1:0] decode_done_buffer;
  wire decode_done_stopped;
  wire dec_rd_valid;
  wire [`NYK_BUF_ID_W-1:0] dec_rd_buffer;
  wire [`NYK_WORD_W-1:0] dec_rd_word_a;
  wire [`NYK_WORD_W-1:0] dec_rd_word_b;
  wire [1:0] dec_wr_valid;
  wire [2*`NYK_BUF_ID_W-1:0] dec_wr_buffer;
  wire [1:0] dec_wr_enable_a;
  wire [1:0] dec_wr_enable_b;
  wire [2*`NYK_WORD_W-1:0] dec_wr_word_a;
  wire [2*`NYK_WORD_W-1:0] dec_wr_word_b;
  wire [2*`NYK_POST_W*LIFT-1:0] dec_wr_post_a;
  wire [2*`NYK_POST_W*LIFT-1:0] dec_wr_post_b;
  wire chk_rd_valid;
  wire [`NYK_WORD_W-1:0] chk_rd_word_a;
  wire [`NYK_WORD_W-1:0] chk_rd_word_b;
  wire check_done;
  wire [`NYK_BUF_ID_W-1:0] check_done_buffer;
  wire check_uncorrectable;
  wire [`NYK_ITER_W-1:0] check_iterations;
  wire [CHECK_COUNT_W-1:0] check_corrected;
  wire [CHECK_COUNT_W-1:0] check_bits;
  wire [`NYK_SHIFT_W-1:0] rot_shift;

  // OUTPUT
  wire out_rd_valid;
  wire [`NYK_COL_W-1:0] out_rd_column;
  wire [`NYK_BUF_ID_W-1:0] rot_buffer;
  wire [`NYK_COL_W-1:0] rot_column;
  wire ev_frame_delivered;
  wire ev_frame_uncorrectable;

  // REGISTERS
  wire cfg_forced;
  wire [`NYK_RATE_W-1:0] cfg_forced_rate;
  wire cfg_early_stop;
  wire [HUNT_W-1:0] cfg_hunt_threshold;

  wire [`NYK_LINE_W-1:0] cfg_lane_class;
  wire [`NYK_EXT_MAX*ESTIMATE_W-1:0] cfg_threshold;
  wire [ESTIMATE_W-1:0] cfg_hysteresis;
  wire cfg_shaped;
  wire [`NYK_SHAPE_PRIOR_W-1:0] cfg_prior;
  wire [ESTIMATE_W-1:0] cfg_shape_offset;

  // ESTIMATOR
  wire [`NYK_RATE_W-1:0] our_request;
  wire [ESTIMATE_W-1:0] estimate;
  wire estimate_valid;

  // UNITS
  nyk_enc #(
      .LIFT(LIFT)
  ) u_enc (
      .clk(clk),
      .rst(rst),
      .s_info_tdata(s_info_tdata),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .s_info_tlast(s_info_tlast),
      .s_info_tuser(s_info_tuser),
      .m_code_data(m_code_data),
      .m_code_valid(m_code_valid),
      .cfg_forced(cfg_forced),
      .cfg_forced_rate(cfg_forced_rate),
      .peer_request(peer_request),
      .our_request(our_request),
      .cfg_shaped(cfg_shaped),
      .tx_rate(tx_rate),
      .tx_next(tx_next),
      .tx_pending(tx_pending),
      .ev_frame_sent(ev_frame_sent),
      .ev_fill_sent(ev_fill_sent),
      .ev_framing_error(ev_framing_error)
  );

  nyk_sync #(
      .LIFT(LIFT)
  ) u_sync (
      .clk(clk),
      .rst(rst),
      .s_llr_data(s_llr_data),
      .s_llr_valid(s_llr_valid),
      .cfg_hunt_threshold(cfg_hunt_threshold),
      .cfg_shaped(cfg_shaped),
      .cfg_prior(cfg_prior),
      .time_now(time_now),
      .fill_start(fill_start),
      .fill_grant(fill_grant),
      .fill_buffer(fill_buffer),
      .col_valid(col_valid),
      .col_buffer(col_buffer),
      .col_index(col_index),
      .col_llr(col_llr),
      .col_hard(col_hard),
      .close_valid(close_valid),
      .close_buffer(close_buffer),
      .close_rate(close_rate),
      .close_fill(close_fill),
      .close_stamp(close_stamp),
      .abort_valid(abort_valid),
      .abort_buffer(abort_buffer),
      .rx_locked(rx_locked),
      .rx_rate(rx_rate),
      .peer_request(peer_request),
      .ev_cw_failed(ev_cw_failed),
      .ev_header_missed(ev_header_missed),
      .ev_lock_lost(ev_lock_lost),
      .ev_rx_rate_change(ev_rx_rate_change)
  );

  nyk_buf #(
      .LIFT(LIFT)
  ) u_buf (
      .clk(clk),
      .rst(rst),
      .time_now(time_now),
      .fill_start(fill_start),
      .fill_grant(fill_grant),
      .fill_buffer(fill_buffer),
      .col_valid(col_valid),
      .col_buffer(col_buffer),
      .col_index(col_index),
      .col_llr(col_llr),
      .col_hard(col_hard),
      .close_valid(close_valid),
      .close_buffer(close_buffer),
      .close_rate(close_rate),
      .close_fill(close_fill),
      .close_stamp(close_stamp),
      .abort_valid(abort_valid),
      .abort_buffer(abort_buffer),
      .decode_active(decode_active),
      .decode_start(decode_start),
      .decode_rate(decode_rate),
      .decode_slot(decode_slot),
      .decode_age(decode_age),
      .decode_deadline(decode_deadline),
      .decode_done(decode_done),
      .decode_done_buffer(decode_done_buffer),
      .decode_done_stopped(decode_done_stopped),
      .dec_rd_valid(dec_rd_valid),
      .dec_rd_buffer(dec_rd_buffer),
      .dec_rd_word_a(dec_rd_word_a),
      .dec_rd_word_b(dec_rd_word_b),
      .dec_rd_post_a(dec_rd_post_a),
      .dec_rd_post_b(dec_rd_post_b),
      .dec_wr_valid(dec_wr_valid),
      .dec_wr_buffer(dec_wr_buffer),
      .dec_wr_enable_a(dec_wr_enable_a),
      .dec_wr_enable_b(dec_wr_enable_b),
      .dec_wr_word_a(dec_wr_word_a),
      .dec_wr_word_b(dec_wr_word_b),
      .dec_wr_post_a(dec_wr_post_a),
      .dec_wr_post_b(dec_wr_post_b),
      .check_start(check_start),
      .check_buffer(check_buffer),
      .check_rate(check_rate),
      .chk_rd_valid(chk_rd_valid),
      .chk_rd_word_a(chk_rd_word_a),
      .chk_rd_word_b(chk_rd_word_b),
      .chk_rd_post_a(chk_rd_post_a),
      .chk_rd_post_b(chk_rd_post_b),
      .chk_rd_hard_a(chk_rd_hard_a),
      .chk_rd_hard_b(chk_rd_hard_b),
      .check_done(check_done),
      .check_done_buffer(check_done_buffer),
      .release_start(release_start),
      .release_buffer(release_buffer),
      .release_rate(release_rate),
      .release_fill(release_fill),
      .out_rd_valid(out_rd_valid),
      .out_rd_column(out_rd_column),
      .out_rd_post(out_rd_post),
      .ev_frame_received(ev_frame_received),
      .ev_fill_received(ev_fill_received),
      .ev_frame_dropped(ev_frame_dropped),
      .ev_frame_stopped(ev_frame_stopped)
  );

  nyk_dec #(
      .LIFT(LIFT)
  ) u_dec (
      .clk(clk),
      .rst(rst),
      .cfg_early_stop(cfg_early_stop),
      .decode_active(decode_active),
      .decode_start(decode_start),
      .decode_rate(decode_rate),
      .decode_slot(decode_slot),
      .decode_age(decode_age),
      .decode_deadline(decode_deadline),
      .decode_done(decode_done),
      .decode_done_buffer(decode_done_buffer),
      .decode_done_stopped(decode_done_stopped),
      .dec_rd_valid(dec_rd_valid),
      .dec_rd_buffer(dec_rd_buffer),
      .dec_rd_word_a(dec_rd_word_a),
      .dec_rd_word_b(dec_rd_word_b),
      .dec_rd_post_a(dec_rd_post_a),
      .dec_rd_post_b(dec_rd_post_b),
      .dec_wr_valid(dec_wr_valid),
      .dec_wr_buffer(dec_wr_buffer),
      .dec_wr_enable_a(dec_wr_enable_a),
      .dec_wr_enable_b(dec_wr_enable_b),
      .dec_wr_word_a(dec_wr_word_a),
      .dec_wr_word_b(dec_wr_word_b),
      .dec_wr_post_a(dec_wr_post_a),
      .dec_wr_post_b(dec_wr_post_b),
      .check_start(check_start),
      .check_buffer(check_buffer),
      .check_rate(check_rate),
      .chk_rd_valid(chk_rd_valid),
      .chk_rd_word_a(chk_rd_word_a),
      .chk_rd_word_b(chk_rd_word_b),
      .chk_rd_post_a(chk_rd_post_a),
      .chk_rd_post_b(chk_rd_post_b),
      .chk_rd_hard_a(chk_rd_hard_a),
      .chk_rd_hard_b(chk_rd_hard_b),
      .check_done(check_done),
      .check_done_buffer(check_done_buffer),
      .check_uncorrectable(check_uncorrectable),
      .check_iterations(check_iterations),
      .check_corrected(check_corrected),
      .check_bits(check_bits),
      .rot_buffer(rot_buffer),
      .rot_column(rot_column),
      .rot_shift(rot_shift)
  );

  // The estimator closes its window on every frame close of sync.
  nyk_est #(
      .LIFT(LIFT)
  ) u_est (
      .clk(clk),
      .rst(rst),
      .s_llr_data(s_llr_data),
      .s_llr_valid(s_llr_valid),
      .frame_end(close_valid),
      .rx_locked(rx_locked),
      .cfg_lane_class(cfg_lane_class),
      .cfg_threshold(cfg_threshold),
      .cfg_hysteresis(cfg_hysteresis),
      .cfg_shaped(cfg_shaped),
      .cfg_shape_offset(cfg_shape_offset),
      .our_request(our_request),
      .estimate(estimate),
      .estimate_valid(estimate_valid)
  );

  nyk_out #(
      .LIFT(LIFT)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .release_start(release_start),
      .release_buffer(release_buffer),
      .release_rate(release_rate),
      .release_fill(release_fill),
      .out_rd_valid(out_rd_valid),
      .out_rd_column(out_rd_column),
      .out_rd_post(out_rd_post),
      .rot_buffer(rot_buffer),
      .rot_column(rot_column),
      .rot_shift(rot_shift),
      .check_done(check_done),
      .check_done_buffer(check_done_buffer),
      .check_uncorrectable(check_uncorrectable),
      .check_iterations(check_iterations),
      .m_info_tdata(m_info_tdata),
      .m_info_tvalid(m_info_tvalid),
      .m_info_tlast(m_info_tlast),
      .m_info_tuser(m_info_tuser),
      .ev_frame_delivered(ev_frame_delivered),
      .ev_frame_uncorrectable(ev_frame_uncorrectable)
  );

  nyk_csr #(
      .LIFT(LIFT)
  ) u_csr (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .cfg_forced(cfg_forced),
      .cfg_forced_rate(cfg_forced_rate),
      .cfg_early_stop(cfg_early_stop),
      .cfg_hunt_threshold(cfg_hunt_threshold),
      .cfg_lane_class(cfg_lane_class),
      .cfg_threshold(cfg_threshold),
      .cfg_hysteresis(cfg_hysteresis),
      .cfg_shaped(cfg_shaped),
      .cfg_prior(cfg_prior),
      .cfg_shape_offset(cfg_shape_offset),
      .rx_locked(rx_locked),
      .rx_rate(rx_rate),
      .tx_rate(tx_rate),
      .tx_next(tx_next),
      .tx_pending(tx_pending),
      .peer_request(peer_request),
      .our_request(our_request),
      .estimate(estimate),
      .estimate_valid(estimate_valid),
      .ev_frame_sent(ev_frame_sent),
      .ev_fill_sent(ev_fill_sent),
      .ev_framing_error(ev_framing_error),
      .ev_cw_failed(ev_cw_failed),
      .ev_header_missed(ev_header_missed),
      .ev_lock_lost(ev_lock_lost),
      .ev_rx_rate_change(ev_rx_rate_change),
      .ev_frame_received(ev_frame_received),
      .ev_fill_received(ev_fill_received),
      .ev_frame_dropped(ev_frame_dropped),
      .ev_frame_stopped(ev_frame_stopped),
      .ev_frame_delivered(ev_frame_delivered),
      .ev_frame_uncorrectable(ev_frame_uncorrectable),
      .check_done(check_done),
      .check_corrected(check_corrected),
      .check_bits(check_bits),
      .check_iterations(check_iterations)
  );

endmodule
