// Bring-up testbench of the transmit encoder.
`include "nyk_defs.vh"

module tb_enc;

  parameter LIFT = 256;
  parameter SEED = 1;
  parameter CYCLES = 40000;

  localparam BEATS = 24 * LIFT / 64;

  reg         clk = 1'b0;
  reg         rst = 1'b1;
  reg  [63:0] s_info_tdata = 64'd0;
  reg         s_info_tvalid = 1'b0;
  wire        s_info_tready;
  reg         s_info_tlast = 1'b0;
  reg         s_info_tuser = 1'b0;
  wire [15:0] m_code_data;
  wire        m_code_valid;
  reg         cfg_forced = 1'b0;
  reg  [ 3:0] cfg_forced_rate = 4'd8;
  reg  [ 3:0] peer_request = 4'd8;
  reg  [ 3:0] our_request = 4'd8;
  wire [ 3:0] tx_rate;
  wire [ 3:0] tx_next;
  wire        tx_pending;
  wire        ev_frame_sent;
  wire        ev_fill_sent;
  wire        ev_framing_error;

  nyk_enc #(
      .LIFT(LIFT)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .s_info_tdata    (s_info_tdata),
      .s_info_tvalid   (s_info_tvalid),
      .s_info_tready   (s_info_tready),
      .s_info_tlast    (s_info_tlast),
      .s_info_tuser    (s_info_tuser),
      .m_code_data     (m_code_data),
      .m_code_valid    (m_code_valid),
      .cfg_forced      (cfg_forced),
      .cfg_forced_rate (cfg_forced_rate),
      .peer_request    (peer_request),
      .our_request     (our_request),
      .cfg_shaped      (1'b0),
      .tx_rate         (tx_rate),
      .tx_next         (tx_next),
      .tx_pending      (tx_pending),
      .ev_frame_sent   (ev_frame_sent),
      .ev_fill_sent    (ev_fill_sent),
      .ev_framing_error(ev_framing_error)
  );

  always #1 clk = !clk;

  // STIMULUS STATE
  integer log_file;
  integer cycle;
  integer beat;  // beat index in the frame being offered
  integer frame_length;  // beats the source intends for this frame
  integer valid_percent;
  integer seed;
  integer phase;
  integer random_value;
  integer burst_start;  // phase 4: first cycle of a timed burst
  integer burst_end;
  integer burst_delta;
  reg     burst_armed;
  reg     marking;  // start marks from cycle 17000 to the end of phase 2
  reg     start_mark;
  integer cut_odds;  // one restart in this many beats

  function automatic [63:0] random_word();
    random_word = {$urandom(), $urandom()};
  endfunction

  // Frame length: usually right, sometimes short (early tlast) or long (missing tlast).
  // A marking source sends more single-beat and long frames.
  function automatic integer pick_length();
    integer pick;
    pick = $urandom_range(0, 99);
    if (marking && pick < 15) pick_length = 1;
    else if (marking && pick < 45) pick_length = BEATS + $urandom_range(1, 20);
    else if (phase == 2 && pick < 15) pick_length = $urandom_range(1, BEATS - 1);
    else if (phase == 2 && pick < 25) pick_length = BEATS + $urandom_range(1, 20);
    else pick_length = BEATS;
  endfunction

  initial begin
    seed = $urandom(SEED);
    log_file = $fopen("enc_trace.txt", "w");
    $fdisplay(log_file, "# lift %0d beats %0d", LIFT, BEATS);
    cycle = 0;
    burst_start = -1;
    burst_end = -2;
    burst_delta = -2;
    burst_armed = 1'b0;
    beat = 0;
    phase = 0;
    marking = 1'b0;
    valid_percent = 100;
    frame_length = BEATS;
  end

  // Source: offers beats with a random valid pattern, holds them under backpressure.
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Phase plan
    if (cycle == 6000) phase <= 1;
    if (cycle == 14000) phase <= 2;
    if (cycle == 26000) phase <= 3;
    if (cycle == 30000) phase <= 4;
    marking = (phase == 2 && cycle >= 17000);
    case (phase)
      0: valid_percent = 100;
      1: valid_percent = (12 * LIFT + 255) / 256;
      2: valid_percent = 70;
      default: valid_percent = (25 * LIFT + 255) / 256;
    endcase

    // Rate targets change now and then
    if (phase == 4) begin
      cfg_forced      <= 1'b1;
      cfg_forced_rate <= 4'd8;
    end else if (cycle % 2500 == 1200 || (phase == 3 && cycle % 700 == 0)) begin
      random_value = $urandom_range(0, 8);
      if (phase == 0) begin
        cfg_forced      <= 1'b1;
        cfg_forced_rate <= random_value[3:0];
      end else begin
        cfg_forced <= $urandom_range(0, 1);
        cfg_forced_rate <= $urandom_range(0, 8);
        peer_request <= random_value[3:0];
      end
    end
    if (cycle % 1700 == 300) our_request <= $urandom_range(0, 8);

    // Resets at the start and in mid-traffic
    if (cycle == 3) rst <= 1'b0;
    if (cycle == 20011) rst <= 1'b1;
    if (cycle == 20014) rst <= 1'b0;

    if (rst) begin
      s_info_tvalid <= 1'b0;
      s_info_tuser  <= 1'b0;
      beat = 0;
      frame_length = pick_length();
    end else begin
      if (s_info_tvalid && s_info_tready) begin
        beat = beat + 1;
        if (beat == frame_length) begin
          beat = 0;
          frame_length = pick_length();
        end
      end
      // Phase 4 times each tlast a few cycles around the readiness limit of
      // the frame after next, using the frame event as the time reference.
      if (phase == 4 && (ev_frame_sent || ev_fill_sent) && tx_rate == 4'd8 && !tx_pending) begin
        burst_armed = !burst_armed;
        if (burst_armed) begin
          burst_end   = cycle + 3 + 584 - 200 + burst_delta;
          burst_start = burst_end - (frame_length - beat - 1);
          burst_delta = (burst_delta == 2) ? -2 : burst_delta + 1;
        end
      end
      if (phase == 4) begin
        if (!s_info_tvalid || s_info_tready) begin
          if (cycle + 1 >= burst_start && cycle + 1 <= burst_end) begin
            s_info_tvalid <= 1'b1;
            s_info_tdata  <= random_word();
            s_info_tlast  <= (beat == frame_length - 1);
            s_info_tuser  <= 1'b0;
          end else begin
            s_info_tvalid <= 1'b0;
          end
        end
      end else if (!s_info_tvalid || s_info_tready) begin
        if ($urandom_range(0, 99) < valid_percent) begin
          // A marking source sometimes restarts in mid-frame, as after a
          // reset of its own, and marks the first beat of most frames.
          start_mark = marking && beat == 0 && $urandom_range(0, 99) < 70;
          cut_odds   = (beat < BEATS) ? 2 * BEATS : 2;
          if (marking && beat > 0 && $urandom_range(1, cut_odds) == 1) begin
            beat = 0;
            frame_length = pick_length();
            start_mark = 1'b1;
          end
          s_info_tvalid <= 1'b1;
          s_info_tdata  <= random_word();
          s_info_tlast  <= (beat == frame_length - 1);
          s_info_tuser  <= start_mark;
        end else begin
          s_info_tvalid <= 1'b0;
        end
      end
    end

    $fdisplay(
        log_file, "%0d %0d %0d %0d %0d %h %0d %h %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        cycle, rst, s_info_tvalid, s_info_tready, s_info_tlast, s_info_tdata, m_code_valid,
        m_code_data, tx_rate, tx_next, tx_pending, ev_frame_sent, ev_fill_sent, ev_framing_error,
        cfg_forced, cfg_forced_rate, peer_request, our_request, s_info_tuser);

    if (cycle == CYCLES + 12000) begin
      $fclose(log_file);
      $finish;
    end
  end

endmodule
