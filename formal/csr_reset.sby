[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D NYK_LIFT=32 -D RESET_RULES -I rtl rtl/nyk_csr_counter.v rtl/nyk_csr.v csr_response.sv --top nyk_csr_formal
prep -top nyk_csr_formal
memory_map

[files]
../rtl
csr_response.sv
