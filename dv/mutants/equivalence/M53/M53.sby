[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl_gold rtl_gold/nyk_cpr_frame_match.v rtl_gate/nyk_cpr_frame_match.v miter.sv --top nyk_cpr_frame_match_miter
prep -top nyk_cpr_frame_match_miter

[files]
rtl_gold
rtl_gate
miter.sv
