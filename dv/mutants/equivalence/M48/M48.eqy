[gold]
read_slang -I rtl_gold rtl_gold/nyk_cpr_bps_window.v --top nyk_cpr_bps_window
prep -top nyk_cpr_bps_window
memory_map

[gate]
read_slang -I rtl_gate rtl_gate/nyk_cpr_bps_window.v --top nyk_cpr_bps_window_mutant
prep -top nyk_cpr_bps_window_mutant
memory_map
rename nyk_cpr_bps_window_mutant nyk_cpr_bps_window

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
