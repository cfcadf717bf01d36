[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl_gold rtl_gold/nyk_cpr_phase.v rtl_gate/nyk_cpr_phase.v miter.sv --top nyk_cpr_phase_miter
prep -top nyk_cpr_phase_miter

[files]
rtl_gold
rtl_gate
miter.sv
