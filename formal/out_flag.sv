// Sideband of delivered frames against the check results, at nyk_out alone.
`include "nyk_defs.vh"

module nyk_out_formal #(
    parameter LIFT = 32
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        release_start,
    input wire [   `NYK_BUF_ID_W-1:0] release_buffer,
    input wire [     `NYK_RATE_W-1:0] release_rate,
    input wire                        release_fill,
    input wire [`NYK_POST_W*LIFT-1:0] out_rd_post,
    input wire [    `NYK_SHIFT_W-1:0] rot_shift,
    input wire                        check_done,
    input wire [   `NYK_BUF_ID_W-1:0] check_done_buffer,
    input wire                        check_uncorrectable,
    input wire [     `NYK_ITER_W-1:0] check_iterations
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ITER_W = `NYK_ITER_W;
  localparam TUSER_W = `NYK_TUSER_W;
  localparam FRAME_BEATS = `NYK_INFO_COLS * LIFT / `NYK_INFO_W;
  localparam RELEASE_GAP = 200;

  wire                    out_rd_valid;
  wire [  `NYK_COL_W-1:0] out_rd_column;
  wire [`NYK_BUF_ID_W-1:0] rot_buffer;
  wire [  `NYK_COL_W-1:0] rot_column;
  wire [ `NYK_INFO_W-1:0] m_info_tdata;
  wire                    m_info_tvalid;
  wire                    m_info_tlast;
  wire [     TUSER_W-1:0] m_info_tuser;
  wire                    ev_frame_delivered;
  wire                    ev_frame_uncorrectable;

  nyk_out #(
      .LIFT(LIFT)
  ) dut (
      .clk                   (clk),
      .rst                   (rst),
      .release_start         (release_start),
      .release_buffer        (release_buffer),
      .release_rate          (release_rate),
      .release_fill          (release_fill),
      .out_rd_valid          (out_rd_valid),
      .out_rd_column         (out_rd_column),
      .out_rd_post           (out_rd_post),
      .rot_buffer            (rot_buffer),
      .rot_column            (rot_column),
      .rot_shift             (rot_shift),
      .check_done            (check_done),
      .check_done_buffer     (check_done_buffer),
      .check_uncorrectable   (check_uncorrectable),
      .check_iterations      (check_iterations),
      .m_info_tdata          (m_info_tdata),
      .m_info_tvalid         (m_info_tvalid),
      .m_info_tlast          (m_info_tlast),
      .m_info_tuser          (m_info_tuser),
      .ev_frame_delivered    (ev_frame_delivered),
      .ev_frame_uncorrectable(ev_frame_uncorrectable)
  );

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // RELEASE SPACING
  // Releases are at least 200 cycles apart, and a released buffer is not
  // checked again while its beats leave.
  reg [7:0] since_release;
  always @(posedge clk) begin
    if (rst) since_release <= RELEASE_GAP;
    else if (release_start) since_release <= 8'd0;
    else if (since_release != RELEASE_GAP) since_release <= since_release + 1'b1;
  end

  reg [`NYK_BUF_ID_W-1:0] released_buffer;
  always @(posedge clk) if (release_start) released_buffer <= release_buffer;

  always @(*) begin
    if (!rst && release_start) assume (since_release == RELEASE_GAP);
    if (!rst && check_done && since_release != RELEASE_GAP) assume (check_done_buffer != released_buffer);
    if (!rst && check_done && release_start) assume (check_done_buffer != release_buffer);
  end

  // CHECK RESULT OF EACH BUFFER
  reg [BUFFERS-1:0] flag_of;
  reg [BUFFERS*ITER_W-1:0] iterations_of;
  always @(posedge clk) begin
    if (check_done) begin
      flag_of[check_done_buffer] <= check_uncorrectable;
      iterations_of[check_done_buffer*ITER_W+:ITER_W] <= check_iterations;
    end
  end

  // Which buffers have a check result since reset
  reg [BUFFERS-1:0] checked;
  always @(posedge clk) begin
    if (rst) checked <= {BUFFERS{1'b0}};
    else if (check_done) checked[check_done_buffer] <= 1'b1;
  end
  always @(*) if (!rst && release_start && !release_fill) assume (checked[release_buffer]);

  // EXPECTED SIDEBAND OF THE FRAME ON THE PORT
  reg [TUSER_W-1:0] expected_tuser;
  reg               expected_valid;
  reg [7:0]         beats_seen;
  always @(posedge clk) begin
    if (rst) begin
      expected_valid <= 1'b0;
      beats_seen     <= 8'd0;
    end else begin
      if (release_start && !release_fill) begin
        expected_valid <= 1'b1;
        expected_tuser <= {flag_of[release_buffer], iterations_of[release_buffer*ITER_W+:ITER_W], release_rate};
        beats_seen     <= 8'd0;
      end else if (m_info_tvalid) begin
        beats_seen <= beats_seen + 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!rst) begin
      if (m_info_tvalid) assert (expected_valid && m_info_tuser == expected_tuser);
      if (m_info_tvalid) assert (m_info_tlast == (beats_seen == FRAME_BEATS - 1));
      assert (ev_frame_uncorrectable == (ev_frame_delivered && expected_tuser[TUSER_W-1]));
      if (ev_frame_delivered) assert (expected_valid);
    end
  end

endmodule
