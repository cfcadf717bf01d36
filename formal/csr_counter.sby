[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -I rtl rtl/nyk_csr_counter.v rtl/nyk_csr.v csr_counter.sv --top nyk_csr_count_formal
prep -top nyk_csr_count_formal
memory_map

[files]
../rtl
csr_counter.sv
