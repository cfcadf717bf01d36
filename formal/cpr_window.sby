[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/nyk_cpr_bps_window.v cpr_window.sv --top nyk_cpr_window_formal
prep -top nyk_cpr_window_formal
memory_map

[files]
../rtl
cpr_window.sv
