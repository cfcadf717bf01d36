[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl_gold rtl_gold/nyk_csr_counter.v rtl_gold/nyk_cpr_csr.v rtl_gate/nyk_cpr_csr.v miter.sv --top nyk_cpr_csr_miter
prep -top nyk_cpr_csr_miter

[files]
rtl_gold
rtl_gate
miter.sv
