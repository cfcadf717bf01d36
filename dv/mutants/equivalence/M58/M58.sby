[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl_gold rtl_gold/nyk_cpr_bps_window.v rtl_gold/nyk_cpr_bps_argmin.v rtl_gate/nyk_cpr_bps_window.v miter.sv --top nyk_cpr_bps_window_miter
prep -top nyk_cpr_bps_window_miter

[files]
rtl_gold
rtl_gate
miter.sv
