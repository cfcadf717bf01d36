// Handshakes, block weights, frame order, receive latency and composition changes of the distribution matcher.
`include "nyk_defs.vh"

module nyk_dm_checker #(
    parameter int LIFT = `NYK_LIFT
) (
    input logic                      clk,
    input logic                      rst,
    input logic [   `NYK_INFO_W-1:0] s_data_tdata,
    input logic                      s_data_tvalid,
    input logic                      s_data_tready,
    input logic [   `NYK_INFO_W-1:0] m_info_tdata,
    input logic                      m_info_tvalid,
    input logic                      m_info_tready,
    input logic                      m_info_tlast,
    input logic                      m_info_tuser,
    input logic                      s_info_tvalid,
    input logic                      s_info_tlast,
    input logic [   `NYK_INFO_W-1:0] m_data_tdata,
    input logic                      m_data_tvalid,
    input logic                      m_data_tlast,
    input logic [`NYK_DM_USER_W-1:0] m_data_tuser,
    input logic [              11:0] s_axil_awaddr,
    input logic                      s_axil_awvalid,
    input logic                      s_axil_awready,
    input logic [              31:0] s_axil_wdata,
    input logic [               3:0] s_axil_wstrb,
    input logic                      s_axil_wvalid,
    input logic                      s_axil_wready,
    input logic [               1:0] s_axil_bresp,
    input logic                      s_axil_bvalid,
    input logic                      s_axil_bready,
    input logic [              11:0] s_axil_araddr,
    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic [              31:0] s_axil_rdata,
    input logic [               1:0] s_axil_rresp,
    input logic                      s_axil_rvalid,
    input logic                      s_axil_rready,
    input logic                      irq,

    // Nets between the units
    input logic                        tx_enable,
    input logic [`NYK_DM_WEIGHT_W-1:0] tx_weight,
    input logic                        rx_enable,
    input logic [`NYK_DM_WEIGHT_W-1:0] rx_weight,
    input logic                        begin_valid,
    input logic [`NYK_DM_WEIGHT_W-1:0] begin_weight,
    input logic                        tx_block_valid,
    input logic [`NYK_DM_WEIGHT_W-1:0] tx_block_weight,
    input logic                        tx_block_ready,
    input logic                        match_valid,
    input logic [          LIFT/2-1:0] match_data,
    input logic                        tx_frame_sent,
    input logic                        tx_frame_shaped,
    input logic                        frame_valid,
    input logic [`NYK_DM_WEIGHT_W-1:0] frame_weight,
    input logic                        rx_frame_begin,
    input logic [`NYK_DM_WEIGHT_W-1:0] rx_begin_weight
);

  localparam int N = LIFT / 2;
  localparam int BEAT_W = `NYK_INFO_W;
  localparam int FRAME_BEATS = 24 * LIFT / BEAT_W;
  localparam int BLOCKS = `NYK_DM_BLOCKS;
  localparam int BLOCK_BEATS = BLOCKS * N / BEAT_W;
  localparam int LATENCY = `NYK_DM_RX_LATENCY;
  localparam int WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam int QUEUE = 64;  // blocks or frames in flight, a power of two
  localparam int QUEUE_W = $clog2(QUEUE);

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge, as in the other checkers.

  // RESET
  a_ready_reset :
  assert property (@(posedge clk) rst |-> !s_data_tready && !s_axil_awready && !s_axil_wready &&
      !s_axil_arready)
  else $error("a ready is high in reset");

  a_valid_reset :
  assert property (@(posedge clk) rst |-> !m_info_tvalid && !m_data_tvalid && !s_axil_bvalid &&
      !s_axil_rvalid && !irq)
  else $error("a valid or irq is high in reset");

  // CLIENT STREAM
  a_s_data_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_data_tvalid && !s_data_tready |=> s_data_tvalid && $stable(
      s_data_tdata
  ))
  else $error("the client dropped or changed a beat before it was taken");

  // INFORMATION TO THE CODEC
  a_m_info_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_info_tvalid && !m_info_tready |=> m_info_tvalid && $stable(
      m_info_tdata
  ) && $stable(
      m_info_tlast
  ))
  else $error("m_info beat dropped or changed before it was taken");

  a_m_info_no_gap :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_info_tvalid && m_info_tready && !m_info_tlast |=> m_info_tvalid)
  else $error("m_info_tvalid fell inside a frame");

  int info_beat;
  always_ff @(posedge clk) begin
    if (rst) info_beat <= 0;
    else if (m_info_tvalid && m_info_tready) info_beat <= m_info_tlast ? 0 : info_beat + 1;
  end

  a_m_info_last :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_info_tvalid |-> m_info_tlast == (info_beat == FRAME_BEATS - 1))
  else $error("m_info_tlast not on beat %0d of the frame", FRAME_BEATS - 1);

  // COMPOSITION AT A TRANSMIT FRAME BOUNDARY
  a_begin_sampled :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) begin_valid |-> $past(
      tx_enable
  ) && begin_weight == $past(
      tx_weight
  ))
  else $error("a frame began without TX_ENABLE or with another W than TX_COMPOSITION");

  logic [WEIGHT_W-1:0] input_weight;
  always_ff @(posedge clk) begin
    if (rst) input_weight <= '0;
    else if (begin_valid) input_weight <= begin_weight;
  end

  // A frame's first block can leave in the cycle of its begin_valid.
  logic [WEIGHT_W-1:0] block_frame_weight;
  assign block_frame_weight = begin_valid ? begin_weight : input_weight;

  a_block_weight_constant :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) tx_block_valid |-> block_frame_weight != '0 && tx_block_weight == block_frame_weight)
  else $error("a block left the input with another W than its frame's");

  a_block_ready :
  assert property (@(posedge clk) disable iff ($sampled(rst)) tx_block_valid |-> tx_block_ready)
  else $error("a block was handed to the matcher without a free slot");

  // WEIGHT OF EVERY MATCHER BLOCK
  // Blocks leave the matcher in the order they entered it.
  logic [WEIGHT_W-1:0] block_queue[QUEUE];
  logic [QUEUE_W-1:0] block_write;
  logic [QUEUE_W-1:0] block_read;
  logic [QUEUE_W:0] block_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      block_write <= '0;
      block_read  <= '0;
      block_count <= '0;
    end else begin
      if (tx_block_valid) begin
        block_queue[block_write] <= tx_block_weight;
        block_write <= block_write + 1'b1;
      end
      if (match_valid) block_read <= block_read + 1'b1;
      block_count <= block_count + (QUEUE_W + 1)'(tx_block_valid) - (QUEUE_W + 1)'(match_valid);
    end
  end

  a_block_queue :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) (!match_valid || block_count != '0) && int'(block_count) < QUEUE)
  else $error("a matcher block left that never entered, or too many are in flight");

  a_block_ones :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) match_valid |-> $countones(
      match_data
  ) == int'(block_queue[block_read]))
  else $error("a matcher block does not hold exactly W ones");

  // FRAME ORDER
  // Frames leave in the order they began, each with its own W in every
  // block that reaches m_info.
  logic [WEIGHT_W-1:0] frame_queue[4];
  logic [1:0] frame_write;
  logic [1:0] frame_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_write <= '0;
      frame_read  <= '0;
    end else begin
      if (begin_valid) begin
        frame_queue[frame_write] <= begin_weight;
        frame_write <= frame_write + 1'b1;
      end
      if (m_info_tvalid && m_info_tready && m_info_tlast) frame_read <= frame_read + 1'b1;
    end
  end

  logic [WEIGHT_W-1:0] sent_weight;
  assign sent_weight = frame_queue[frame_read];

  a_frames_begun :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_info_tvalid |-> frame_write != frame_read)
  else $error("a frame is offered that never began");

  a_frame_sent_shaped :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) tx_frame_sent |-> m_info_tvalid && m_info_tready && m_info_tlast &&
      tx_frame_shaped == (sent_weight != '0))
  else $error("the sent frame's report does not match the oldest frame begun");

  // The ones of each block are counted again on m_info.
  localparam int SLICES = (N < BEAT_W) ? BEAT_W / N : 1;
  localparam int SLICE_W = BEAT_W / SLICES;
  localparam int BEATS_PER_BLOCK = (N > BEAT_W) ? N / BEAT_W : 1;

  int slice_ones[SLICES];
  int carried_ones;
  logic info_block_end;
  logic [SLICES-1:0] slice_wrong;

  always_comb begin
    info_block_end = ((info_beat + 1) % BEATS_PER_BLOCK) == 0;
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_ones[slice] = $countones(m_info_tdata[slice*SLICE_W+:SLICE_W]);
      if (BEATS_PER_BLOCK > 1) slice_ones[slice] = slice_ones[slice] + carried_ones;
      slice_wrong[slice] = slice_ones[slice] != int'(sent_weight);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) carried_ones <= 0;
    else if (m_info_tvalid && m_info_tready) carried_ones <= info_block_end ? 0 : slice_ones[0];
  end

  a_info_block_ones :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_info_tvalid && (sent_weight != '0) && (info_beat < BLOCK_BEATS) &&
      info_block_end |-> slice_wrong == '0)
  else $error("a block on m_info does not hold the W of its frame");

  // AXI4-LITE
  a_aw_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("the master dropped or changed a write address");

  a_w_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("the master dropped or changed write data");

  a_ar_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("the master dropped or changed a read address");

  a_b_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("a write response dropped or changed before it was taken");

  a_r_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("a read response dropped or changed before it was taken");

  a_resp_code :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) (!s_axil_bvalid || !s_axil_bresp[0]) && (!s_axil_rvalid || !s_axil_rresp[0]))
  else $error("a response other than OKAY or SLVERR");

  // Each ready stays low from its handshake until the response is taken,
  // and the response comes two cycles after the later handshake.
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic write_waiting;
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) aw_open <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) w_open <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) ar_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) ar_open <= 1'b0;
    end
  end

  logic write_complete;
  assign write_complete = ((s_axil_awvalid && s_axil_awready) || aw_open) &&
      ((s_axil_wvalid && s_axil_wready) || w_open) && !write_waiting;

  always_ff @(posedge clk) begin
    if (rst) write_waiting <= 1'b0;
    else if (write_complete) write_waiting <= 1'b1;
    else if (s_axil_bvalid && s_axil_bready) write_waiting <= 1'b0;
  end

  a_ready_low :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) (!aw_open || !s_axil_awready) && (!w_open || !s_axil_wready) && (!ar_open || !s_axil_arready))
  else $error("a ready rose before the response was taken");

  a_write_response :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) write_complete |-> !s_axil_bvalid ##1 !s_axil_bvalid ##1 s_axil_bvalid)
  else $error("the write response is not two cycles after the later handshake");

  a_read_response :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_arvalid && s_axil_arready |-> !s_axil_rvalid ##1 !s_axil_rvalid ##1 s_axil_rvalid)
  else $error("the read response is not two cycles after its handshake");

  a_response_expected :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) (!s_axil_bvalid || write_waiting) && (!s_axil_rvalid || ar_open))
  else $error("a response with no request");

  // RECEIVE FRAMES
  // The checker follows the framing rules on s_info: a frame of exactly
  // FRAME_BEATS beats in consecutive cycles with tlast on the last, begun
  // with RX_ENABLE while fewer than two frames are held, gives a packet whose
  // last beat comes LATENCY cycles after the frame's last beat. A cycle
  // without a beat ends a frame or a discard. A frame is held from its first
  // beat to its packet's last beat or its framing error, inclusive.
  int rx_beat;
  int rx_held;
  logic rx_error_end;
  logic rx_discard;
  logic rx_taken;
  logic [WEIGHT_W-1:0] rx_frame_weight;
  logic rx_first;
  logic rx_good_end;
  logic [LATENCY-1:0] end_line;

  assign rx_first = s_info_tvalid && !rx_discard && (rx_beat == 0);
  logic rx_take;
  logic rx_frame_taken;
  logic rx_frame_end;
  assign rx_take = rx_first && rx_enable && (rx_held < 2);
  assign rx_frame_taken = rx_first ? rx_take : rx_taken;
  assign rx_frame_end = s_info_tvalid ? !rx_discard &&
      (s_info_tlast || (rx_beat == FRAME_BEATS - 1)) : rx_beat != 0;
  assign rx_good_end = rx_frame_end && s_info_tvalid && s_info_tlast &&
      (rx_beat == FRAME_BEATS - 1) && rx_frame_taken;
  assign rx_error_end = rx_frame_end && rx_frame_taken && !rx_good_end;

  always_ff @(posedge clk) begin
    if (rst) begin
      rx_beat         <= 0;
      rx_held         <= 0;
      rx_discard      <= 1'b0;
      rx_taken        <= 1'b0;
      rx_frame_weight <= '0;
      end_line        <= '0;
    end else begin
      end_line <= {end_line[LATENCY-2:0], rx_good_end};
      rx_held  <= rx_held + int'(rx_take) - int'(rx_error_end) - int'(end_line[LATENCY-1]);
      if (s_info_tvalid) begin
        if (rx_discard) begin
          if (s_info_tlast) rx_discard <= 1'b0;
        end else begin
          if (rx_first) begin
            rx_taken        <= rx_take;
            rx_frame_weight <= rx_weight;
          end
          if (s_info_tlast) begin
            rx_beat <= 0;
          end else if (rx_beat == FRAME_BEATS - 1) begin
            rx_beat    <= 0;
            rx_discard <= 1'b1;
          end else begin
            rx_beat <= rx_beat + 1;
          end
        end
      end else begin
        rx_beat    <= 0;
        rx_discard <= 1'b0;
      end
    end
  end

  // FIXED RECEIVE LATENCY
  a_rx_latency :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) (m_data_tvalid && m_data_tlast) == end_line[LATENCY-1])
  else $error("a packet's last beat is not %0d cycles after its frame's last beat", LATENCY);

  a_m_data_idle :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !m_data_tvalid |-> m_data_tdata == '0 && !m_data_tlast && m_data_tuser == '0)
  else $error("m_data carries data, tlast or tuser while tvalid is low");

  // COMPOSITION AT A RECEIVE FRAME BOUNDARY
  a_rx_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rx_held >= 0 && rx_held <= 2)
  else $error("the checker's count of held frames left 0..2");

  a_rx_begin :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) rx_frame_begin |-> rx_first && rx_enable && rx_begin_weight == rx_weight)
  else $error("a received frame began with another W than RX_COMPOSITION, or off its first beat");

  // Descriptors of good frames leave in order, each with the W of its first beat.
  logic [WEIGHT_W-1:0] rx_queue[4];
  logic [1:0] rx_write;
  logic [1:0] rx_read;
  logic [WEIGHT_W-1:0] rx_good_weight;
  assign rx_good_weight = rx_first ? rx_weight : rx_frame_weight;

  always_ff @(posedge clk) begin
    if (rst) begin
      rx_write <= '0;
      rx_read  <= '0;
    end else begin
      if (rx_good_end) begin
        rx_queue[rx_write] <= rx_good_weight;
        rx_write <= rx_write + 1'b1;
      end
      if (frame_valid) rx_read <= rx_read + 1'b1;
    end
  end

  a_rx_descriptor :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) frame_valid |-> ((rx_write != rx_read) && frame_weight == rx_queue[rx_read]) ||
      ((rx_write == rx_read) && rx_good_end && frame_weight == rx_good_weight))
  else $error("a received frame's descriptor has another W than its first beat's");

  // START MARK ON M_INFO
  a_m_info_first :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) m_info_tuser == (m_info_tvalid && info_beat == 0))
  else $error("m_info_tuser is not high on exactly the first beat of a frame");

endmodule
