[options]
mode prove
depth 10
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -G LIFT_W=5 -I rtl rtl/nyk_code_table.v rtl/nyk_dec_shifter.v rtl/nyk_dec_check.v check_flag.sv --top nyk_check_formal
prep -top nyk_check_formal
memory_map
flatten
opt -full

[files]
../rtl
check_flag.sv
