// Frame period and beat count of the line framer, with free inputs.
`include "nyk_defs.vh"

module nyk_enc_formal #(
    parameter LIFT = 32
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   cfg_forced,
    input wire [`NYK_RATE_W-1:0] cfg_forced_rate,
    input wire [`NYK_RATE_W-1:0] peer_request,
    input wire [`NYK_RATE_W-1:0] our_request,
    input wire                   send_ready,
    input wire [           63:0] info_rd_data,
    input wire [       LIFT-1:0] parity_rd_data
);

  localparam RATE_W = `NYK_RATE_W;
  localparam COLUMN_BEATS = LIFT / `NYK_LINE_W;
  localparam FIRST_BEAT = 4;

  wire              m_code_valid;
  wire [RATE_W-1:0] tx_rate;

  nyk_enc_line #(
      .LIFT(LIFT)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .cfg_forced      (cfg_forced),
      .cfg_forced_rate (cfg_forced_rate),
      .peer_request    (peer_request),
      .our_request     (our_request),
      .send_ready      (send_ready),
      .send_slot       (),
      .take            (),
      .take_slot       (),
      .release_valid   (),
      .release_slot    (),
      .info_rd_enable  (),
      .info_rd_addr    (),
      .info_rd_data    (info_rd_data),
      .parity_rd_enable(),
      .parity_rd_addr  (),
      .parity_rd_data  (parity_rd_data),
      .m_code_data     (),
      .m_code_valid    (m_code_valid),
      .tx_rate         (tx_rate),
      .tx_next         (),
      .tx_pending      (),
      .ev_frame_sent   (),
      .ev_fill_sent    ()
  );

  // RESET FIRST
  // Reset is held in the first cycle only, so the first frame is timed from
  // the fall of rst.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst == !started);

  // FRAME CLOCK
  // The period and beat count follow the rate that tx_rate shows on the
  // frame's first beat.
  reg  [        9:0] since_start;
  reg  [RATE_W-1:0] frame_rate;
  reg               framed;
  reg  [        9:0] since_reset;
  wire [        9:0] period = `NYK_FRAME_BASE + `NYK_FRAME_STEP * frame_rate;
  wire [        9:0] beats = `NYK_HDR_BEATS + (`NYK_CORE_COLS + frame_rate) * COLUMN_BEATS;
  reg               valid_last;
  wire              first_beat = m_code_valid && !valid_last;

  always @(posedge clk) begin
    if (rst) begin
      framed      <= 1'b0;
      since_start <= 10'd0;
      since_reset <= 10'd0;
      valid_last  <= 1'b0;
    end else begin
      valid_last <= m_code_valid;
      if (since_reset != 10'h3FF) since_reset <= since_reset + 10'd1;
      if (first_beat) begin
        framed      <= 1'b1;
        since_start <= 10'd1;
        frame_rate  <= tx_rate;
      end else if (since_start != 10'h3FF) begin
        since_start <= since_start + 10'd1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!rst) begin
      if (!framed) assert (m_code_valid == (since_reset == FIRST_BEAT));
      if (framed) begin
        assert (frame_rate <= `NYK_RATE_MAX);
        assert (since_start <= period);
        assert (first_beat == (since_start == period));
        if (since_start != period) assert (m_code_valid == (since_start < beats));
      end

      // INDUCTION STRENGTHENING
      assert (dut.frame_current_reg <= `NYK_RATE_MAX && dut.frame_next_reg <= `NYK_RATE_MAX);
      assert (dut.beat_reg <= dut.period_last);
      if (!framed) assert (since_reset == {6'd0, dut.beat_reg} && dut.beat_reg <= FIRST_BEAT);
      if (framed && dut.beat_reg > FIRST_BEAT) begin
        assert (since_start == dut.beat_reg - FIRST_BEAT);
        assert (frame_rate == dut.frame_current_reg);
      end
      if (framed && dut.beat_reg <= FIRST_BEAT) assert (since_start == period - FIRST_BEAT + dut.beat_reg);
    end
  end

endmodule
