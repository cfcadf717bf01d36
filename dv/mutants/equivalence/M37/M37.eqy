[gold]
read_slang -I rtl_gold rtl_gold/nyk_cpr_bps_metric.v --top nyk_cpr_bps_metric
prep -top nyk_cpr_bps_metric
memory_map

[gate]
read_slang -I rtl_gate rtl_gate/nyk_cpr_bps_metric.v --top nyk_cpr_bps_metric_mutant
prep -top nyk_cpr_bps_metric_mutant
memory_map
rename nyk_cpr_bps_metric_mutant nyk_cpr_bps_metric

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
