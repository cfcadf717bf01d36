[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl_gold rtl_gold/nyk_cpr_bps_window.v rtl_gate/nyk_cpr_bps_window.v window_miter.sv --top nyk_cpr_bps_window_miter
prep -top nyk_cpr_bps_window_miter

[files]
rtl_gold
rtl_gate
window_miter.sv
