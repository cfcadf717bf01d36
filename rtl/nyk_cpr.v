// Carrier-phase recovery of one DP-16QAM subcarrier, four symbols a cycle.
`include "nyk_defs.vh"

module nyk_cpr (
    input  wire                       clk,
    input  wire                       rst,
    // Symbols in
    input  wire [`NYK_CPR_BEAT_W-1:0] s_sym_data,
    input  wire                       s_sym_valid,
    // Symbols out
    output wire [`NYK_CPR_BEAT_W-1:0] m_sym_data,
    output wire                       m_sym_valid,
    output wire [`NYK_CPR_USER_W-1:0] m_sym_user,
    // AXI4-Lite
    input  wire [               11:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [               11:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire                       irq
);

  localparam NCO_SLOT_W = `NYK_CPR_NCO_SLOT_W;

  // SETTINGS
  wire                            enable;
  wire                            loop_enable;
  wire                            hunt_enable;
  wire                            correct_enable;
  wire [    `NYK_CPR_LEVEL_W-1:0] level;
  wire [   `NYK_CPR_WINDOW_W-1:0] window;
  wire [     `NYK_CPR_GAIN_W-1:0] loop_gain;
  wire [`NYK_CPR_THRESHOLD_W-1:0] threshold;
  wire [`NYK_CPR_THRESHOLD_W-1:0] slip_threshold;
  wire                            frequency_write;
  wire [     `NYK_CPR_FREQ_W-1:0] frequency_write_data;

  // OSCILLATOR
  wire [     `NYK_CPR_FREQ_W-1:0] frequency;
  wire [ `NYK_CPR_NCO_BEAT_W-1:0] nco_data;
  wire                            nco_valid;
  wire                            nco_enable;

  nyk_cpr_nco u_nyk_cpr_nco (
      .clk        (clk),
      .rst        (rst),
      .s_sym_data (s_sym_data),
      .s_sym_valid(s_sym_valid),
      .enable     (enable),
      .frequency  (frequency),
      .nco_data   (nco_data),
      .nco_valid  (nco_valid),
      .nco_enable (nco_enable)
  );

  // PHASE SEARCH
  // X takes slots 0 and 2, Y slots 1 and 3.
  wire [`NYK_CPR_PAIR_W-1:0] pair_x = {nco_data[2*NCO_SLOT_W+:NCO_SLOT_W], nco_data[0+:NCO_SLOT_W]};
  wire [`NYK_CPR_PAIR_W-1:0] pair_y = {
    nco_data[3*NCO_SLOT_W+:NCO_SLOT_W], nco_data[NCO_SLOT_W+:NCO_SLOT_W]
  };
  wire [`NYK_CPR_INDEX_W-1:0] estimate_x;
  wire [`NYK_CPR_INDEX_W-1:0] estimate_y;
  wire estimate_valid;
  wire estimate_valid_y;

  nyk_cpr_bps u_nyk_cpr_bps_x (
      .clk           (clk),
      .rst           (rst),
      .pair_data     (pair_x),
      .pair_valid    (nco_valid),
      .level         (level),
      .window        (window),
      .estimate      (estimate_x),
      .estimate_valid(estimate_valid)
  );

  nyk_cpr_bps u_nyk_cpr_bps_y (
      .clk           (clk),
      .rst           (rst),
      .pair_data     (pair_y),
      .pair_valid    (nco_valid),
      .level         (level),
      .window        (window),
      .estimate      (estimate_y),
      .estimate_valid(estimate_valid_y)
  );

  // Both searches carry the same valid, so the unwrap takes that of X.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)wire                        unused_valid = estimate_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */

  // UNWRAP AND FREQUENCY LOOP
  wire                        decision_valid;
  wire [ `NYK_CPR_QUAD_W-1:0] fix_x;
  wire [ `NYK_CPR_QUAD_W-1:0] fix_y;
  wire [`NYK_CPR_PHASE_W-1:0] phase_x;
  wire [`NYK_CPR_PHASE_W-1:0] phase_y;
  wire [ `NYK_CPR_QUAD_W-1:0] quadrant_x;
  wire [ `NYK_CPR_QUAD_W-1:0] quadrant_y;

  nyk_cpr_phase u_nyk_cpr_phase (
      .clk                 (clk),
      .rst                 (rst),
      .estimate_x          (estimate_x),
      .estimate_y          (estimate_y),
      .estimate_valid      (estimate_valid),
      .correction_valid    (decision_valid),
      .correction_x        (fix_x),
      .correction_y        (fix_y),
      .loop_enable         (loop_enable),
      .loop_gain           (loop_gain),
      .frequency_write     (frequency_write),
      .frequency_write_data(frequency_write_data),
      .phase_x             (phase_x),
      .phase_y             (phase_y),
      .quadrant_x          (quadrant_x),
      .quadrant_y          (quadrant_y),
      .frequency           (frequency)
  );

  // ROTATION AND LOOKAHEAD
  wire [ `NYK_CPR_AGE_W-1:0] header_age;
  wire                       header_slot;
  wire                       mark_header;
  wire                       mark_slip_x;
  wire                       mark_slip_y;
  wire                       acquired_set;
  wire                       acquired_clear;
  wire [`NYK_CPR_BEAT_W-1:0] rot_data;
  wire                       rot_valid;

  nyk_cpr_rotate u_nyk_cpr_rotate (
      .clk           (clk),
      .rst           (rst),
      .nco_data      (nco_data),
      .nco_valid     (nco_valid),
      .nco_enable    (nco_enable),
      .phase_x       (phase_x),
      .phase_y       (phase_y),
      .quadrant_x    (quadrant_x),
      .quadrant_y    (quadrant_y),
      .decision_valid(decision_valid),
      .fix_x         (fix_x),
      .fix_y         (fix_y),
      .header_age    (header_age),
      .header_slot   (header_slot),
      .mark_header   (mark_header),
      .mark_slip_x   (mark_slip_x),
      .mark_slip_y   (mark_slip_y),
      .acquired_set  (acquired_set),
      .acquired_clear(acquired_clear),
      .rot_data      (rot_data),
      .rot_valid     (rot_valid),
      .m_sym_data    (m_sym_data),
      .m_sym_valid   (m_sym_valid),
      .m_sym_user    (m_sym_user)
  );

  // FRAME TRACKER
  wire                        event_candidate;
  wire                        event_acquired;
  wire                        event_found;
  wire                        event_missed;
  wire                        event_word_failed;
  wire                        event_slip_x;
  wire                        event_slip_y;
  wire                        event_lock_lost;
  wire [`NYK_CPR_STATE_W-1:0] state;
  wire [ `NYK_CPR_MISS_W-1:0] misses;
  wire [     `NYK_RATE_W-1:0] rate;

  nyk_cpr_frame u_nyk_cpr_frame (
      .clk              (clk),
      .rst              (rst),
      .rot_data         (rot_data),
      .rot_valid        (rot_valid),
      .level            (level),
      .threshold        (threshold),
      .slip_threshold   (slip_threshold),
      .hunt_enable      (hunt_enable),
      .correct_enable   (correct_enable),
      .decision_valid   (decision_valid),
      .fix_x            (fix_x),
      .fix_y            (fix_y),
      .header_age       (header_age),
      .header_slot      (header_slot),
      .mark_header      (mark_header),
      .mark_slip_x      (mark_slip_x),
      .mark_slip_y      (mark_slip_y),
      .acquired_set     (acquired_set),
      .acquired_clear   (acquired_clear),
      .event_candidate  (event_candidate),
      .event_acquired   (event_acquired),
      .event_found      (event_found),
      .event_missed     (event_missed),
      .event_word_failed(event_word_failed),
      .event_slip_x     (event_slip_x),
      .event_slip_y     (event_slip_y),
      .event_lock_lost  (event_lock_lost),
      .state            (state),
      .misses           (misses),
      .rate             (rate)
  );

  // REGISTERS
  nyk_cpr_csr u_nyk_cpr_csr (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .enable              (enable),
      .loop_enable         (loop_enable),
      .hunt_enable         (hunt_enable),
      .correct_enable      (correct_enable),
      .level               (level),
      .window              (window),
      .loop_gain           (loop_gain),
      .threshold           (threshold),
      .slip_threshold      (slip_threshold),
      .frequency_write     (frequency_write),
      .frequency_write_data(frequency_write_data),
      .frequency           (frequency),
      .phase_x             (phase_x),
      .phase_y             (phase_y),
      .quadrant_x          (quadrant_x),
      .quadrant_y          (quadrant_y),
      .state               (state),
      .misses              (misses),
      .rate                (rate),
      .event_candidate     (event_candidate),
      .event_acquired      (event_acquired),
      .event_found         (event_found),
      .event_missed        (event_missed),
      .event_word_failed   (event_word_failed),
      .event_slip_x        (event_slip_x),
      .event_slip_y        (event_slip_y),
      .event_lock_lost     (event_lock_lost)
  );

endmodule
