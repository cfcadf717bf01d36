[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/nyk_cpr_rotate_fix.v rtl/nyk_cpr_rotate.v cpr_boundary.sv --top nyk_cpr_boundary_formal
prep -top nyk_cpr_boundary_formal
flatten
cutpoint w:*symbol_reg
opt_clean
memory_map
opt -fast
setundef -anyseq

[files]
../rtl
cpr_boundary.sv
