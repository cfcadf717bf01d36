[gold]
read_slang -D NYK_LIFT=32 -G LIFT_W=5 -I rtl_gold rtl_gold/nyk_code_table.v rtl_gold/nyk_dec_shifter.v rtl_gold/nyk_dec_check.v --top nyk_dec_check
prep -top nyk_dec_check
memory_map

[gate]
read_slang -D NYK_LIFT=32 -G LIFT_W=5 -I rtl_gate rtl_gate/nyk_code_table.v rtl_gate/nyk_dec_shifter.v rtl_gate/nyk_dec_check.v --top nyk_dec_check_mutant
prep -top nyk_dec_check_mutant
memory_map
rename nyk_dec_check_mutant nyk_dec_check

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
