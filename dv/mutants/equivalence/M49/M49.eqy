[gold]
read_verilog -I rtl_gold rtl_gold/nyk_cpr_frame_match.v
prep -top nyk_cpr_frame_match
memory_map

[gate]
read_verilog -I rtl_gate rtl_gate/nyk_cpr_frame_match.v
prep -top nyk_cpr_frame_match_mutant
memory_map
rename nyk_cpr_frame_match_mutant nyk_cpr_frame_match

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
