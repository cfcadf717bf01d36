[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/nyk_csr_counter.v rtl/nyk_cpr_csr.v cpr_csr_counter.sv --top nyk_cpr_csr_count_formal
prep -top nyk_cpr_csr_count_formal
memory_map

[files]
../rtl
cpr_csr_counter.sv
