// Stream rules and release timing of the information output.
`include "nyk_defs.vh"

module nyk_out_checker #(
    parameter LIFT = `NYK_LIFT
) (
    input logic clk,
    input logic rst,

    input logic                     release_start,
    input logic                     release_fill,
    input logic [`NYK_BUF_ID_W-1:0] release_buffer,
    input logic                     out_rd_valid,
    input logic [ `NYK_SHIFT_W-1:0] rot_shift,
    input logic                     check_done,
    input logic [`NYK_BUF_ID_W-1:0] check_done_buffer,
    input logic                     check_uncorrectable,
    input logic [  `NYK_ITER_W-1:0] check_iterations,
    input logic [  `NYK_RATE_W-1:0] release_rate,
    input logic [  `NYK_INFO_W-1:0] m_info_tdata,
    input logic                     m_info_tvalid,
    input logic                     m_info_tlast,
    input logic [ `NYK_TUSER_W-1:0] m_info_tuser,
    input logic                     ev_frame_delivered,
    input logic                     ev_frame_uncorrectable,

    // Internal state
    input logic request_active_reg
);

  localparam FRAME_BEATS = `NYK_INFO_COLS * LIFT / `NYK_INFO_W;
  localparam FIRST_BEAT = `NYK_OUT_PIPE;
  localparam PREFETCH = LIFT < `NYK_INFO_W;

  // AXI4-STREAM RULES
  valid_low_in_reset :
  assert property (@(posedge clk) rst |-> !m_info_tvalid && !m_info_tlast)
  else $error("m_info_tvalid high in reset");

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.
  valid_known :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !$isunknown({m_info_tvalid, m_info_tlast}))
  else $error("m_info_tvalid or m_info_tlast unknown");

  data_known :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tvalid |-> !$isunknown(
      {m_info_tdata, m_info_tuser}
  ))
  else $error("m_info data unknown on a valid beat");

  last_with_valid :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tlast |-> m_info_tvalid)
  else $error("m_info_tlast without m_info_tvalid");

  beats_contiguous :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tvalid && !m_info_tlast |=> m_info_tvalid)
  else $error("gap inside a frame");

  user_stable :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tvalid && !m_info_tlast |=> $stable(
      m_info_tuser
  ))
  else $error("m_info_tuser changed inside a frame");

  // RELEASE TIMING
  first_beat_on_time :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      release_start && !release_fill |-> ##FIRST_BEAT m_info_tvalid && !$past(
      m_info_tvalid
  ))
  else $error("first beat not %0d cycles after release_start", FIRST_BEAT);

  last_beat_on_time :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      release_start && !release_fill |-> ##(FIRST_BEAT + FRAME_BEATS - 1) m_info_tlast)
  else $error("last beat not at the release time");

  beat_after_release :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tvalid && !$past(
      m_info_tvalid
  ) |-> $past(
      release_start && !release_fill, FIRST_BEAT
  ))
  else $error("frame started without a release");

  fill_is_silent :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      release_start && release_fill |-> ##1 !m_info_tvalid [* (FIRST_BEAT + FRAME_BEATS)])
  else $error("beats sent for a fill frame");

  delivered_with_last :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ev_frame_delivered == m_info_tlast)
  else $error("ev_frame_delivered not with the last beat");

  uncorrectable_event :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ev_frame_uncorrectable == (m_info_tlast && m_info_tuser[`NYK_TUSER_W-1]))
  else $error("ev_frame_uncorrectable does not follow the flag");

  // SIDEBAND FROM THE CHECK
  logic [          `NYK_BUFFERS-1:0] flag_of;
  logic [`NYK_BUFFERS*`NYK_ITER_W-1:0] iterations_of;
  logic [          `NYK_TUSER_W-1:0] expected_tuser;

  always_ff @(posedge clk) begin
    if (check_done) begin
      flag_of[check_done_buffer] <= check_uncorrectable;
      iterations_of[check_done_buffer*`NYK_ITER_W+:`NYK_ITER_W] <= check_iterations;
    end
    if (release_start && !release_fill) begin
      expected_tuser <= {
        flag_of[release_buffer],
        iterations_of[release_buffer*`NYK_ITER_W+:`NYK_ITER_W],
        release_rate
      };
    end
  end

  tuser_from_check :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tvalid |-> m_info_tuser == expected_tuser)
  else $error("m_info_tuser %h is not the check result %h", m_info_tuser, expected_tuser);

  // Beats a frame
  int beat_count;

  always_ff @(posedge clk) begin
    if (rst) beat_count <= 0;
    else if (m_info_tvalid) beat_count <= m_info_tlast ? 0 : beat_count + 1;
  end

  frame_length :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_info_tlast |-> beat_count == FRAME_BEATS - 1)
  else $error("frame of %0d beats", beat_count + 1);

  // READS
  rotation_in_range :
  assert property (@(posedge clk) disable iff ($sampled(rst)) out_rd_valid |-> int'(rot_shift) < LIFT)
  else $error("rotation %0d not below LIFT", rot_shift);

  // Below Z = 64 the frame is read ahead from check_done, so the reads must
  // be over and of the same buffer by release_start.
  if (PREFETCH) begin : g_prefetch
    logic [`NYK_BUF_ID_W-1:0] checked_buffer;

    always_ff @(posedge clk) begin
      if (check_done) checked_buffer <= check_done_buffer;
    end

    prefetch_done :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        release_start |-> !request_active_reg && checked_buffer == release_buffer)
    else $error("frame read ahead not finished or of another buffer at release_start");
  end

endmodule
