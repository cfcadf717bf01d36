[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D NYK_LIFT=32 -I rtl rtl/nyk_crc16.v rtl/nyk_csr_counter.v rtl/nyk_cpr_sine_table.v rtl/nyk_cpr_nco.v rtl/nyk_cpr_bps_rotate.v rtl/nyk_cpr_bps_metric.v rtl/nyk_cpr_bps_window.v rtl/nyk_cpr_bps_argmin.v rtl/nyk_cpr_bps.v rtl/nyk_cpr_phase.v rtl/nyk_cpr_rotate.v rtl/nyk_cpr_rotate_fix.v rtl/nyk_cpr_frame_match.v rtl/nyk_cpr_frame_word.v rtl/nyk_cpr_frame_track.v rtl/nyk_cpr_frame.v rtl/nyk_cpr_csr.v rtl/nyk_cpr.v cpr_latency.sv --top nyk_cpr_latency_formal
prep -top nyk_cpr_latency_formal
memory_map
flatten
opt_clean
setundef -anyseq

[files]
../rtl
cpr_latency.sv
