// oscillator
rtl/nyk_cpr_sine_table.v
rtl/nyk_cpr_nco.v
// phase search
rtl/nyk_cpr_bps_rotate.v
rtl/nyk_cpr_bps_metric.v
rtl/nyk_cpr_bps_window.v
rtl/nyk_cpr_bps_argmin.v
rtl/nyk_cpr_bps.v
// unwrap and frequency loop
rtl/nyk_cpr_phase.v
// rotation and lookahead
rtl/nyk_cpr_rotate.v
rtl/nyk_cpr_rotate_fix.v
// frame tracker
rtl/nyk_cpr_frame_match.v
rtl/nyk_cpr_frame_word.v
rtl/nyk_cpr_frame_track.v
rtl/nyk_cpr_frame.v
// registers
rtl/nyk_cpr_csr.v
// top
rtl/nyk_cpr.v
