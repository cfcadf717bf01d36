[gold]
read_slang -D NYK_LIFT=32 -I rtl_gold rtl_gold/nyk_est_log.v rtl_gold/nyk_est_table.v rtl_gold/nyk_est_multiply.v rtl_gold/nyk_est_blend.v rtl_gold/nyk_est_frame.v --top nyk_est_frame
prep -top nyk_est_frame
memory_map

[gate]
read_slang -D NYK_LIFT=32 -I rtl_gate rtl_gate/nyk_est_log.v rtl_gate/nyk_est_table.v rtl_gate/nyk_est_multiply.v rtl_gate/nyk_est_blend.v rtl_gate/nyk_est_frame.v --top nyk_est_frame_mutant
prep -top nyk_est_frame_mutant
memory_map
rename nyk_est_frame_mutant nyk_est_frame

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
