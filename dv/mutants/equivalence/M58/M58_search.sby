[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl_gold rtl_gold/nyk_cpr_bps_argmin.v search_miter.sv --top nyk_cpr_bps_argmin_miter
prep -top nyk_cpr_bps_argmin_miter

[files]
rtl_gold
search_miter.sv
