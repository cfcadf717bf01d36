[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
# Every register is cut into a state input, shared by both copies, and a
# next-state output, which is compared. The copies then agree from any state
# they share, so from reset on. Arrays are read as registers so that their
# names match in both copies, and wires are split so that a register narrowed
# by opt is cut on its own. Any register left uncut fails the script.

# GOLD
read_verilog -I rtl_gold rtl_gold/nyk_cpr_bps_metric.v
prep -flatten -top nyk_cpr_bps_metric
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
expose -dff -evert-dff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*
rename nyk_cpr_bps_metric gold
design -stash gold

# GATE
read_verilog -I rtl_gate rtl_gate/nyk_cpr_bps_metric.v
prep -flatten -top nyk_cpr_bps_metric_mutant
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
expose -dff -evert-dff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*
rename nyk_cpr_bps_metric_mutant gate
design -stash gate

# MITER
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
rtl_gold
rtl_gate
