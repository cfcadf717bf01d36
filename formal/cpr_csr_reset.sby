[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I rtl rtl/nyk_csr_counter.v rtl/nyk_cpr_csr.v cpr_csr_reset.sv --top nyk_cpr_csr_reset_formal
prep -top nyk_cpr_csr_reset_formal
memory_map

[files]
../rtl
cpr_csr_reset.sv
