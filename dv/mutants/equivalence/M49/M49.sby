[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
# Every register is cut into a state input, shared by both copies, and a
# next-state output, which is compared. The copies then agree from any state
# they share, so from reset on. Wires are split so that a register narrowed
# by opt is cut on its own. Any register left uncut fails the script.

# read_slang drops the write of the extra soft-value pass, which lies wholly
# past the end of beat_soft, as the simulators do. Its reads past the end of
# rot_data leave x only in coordinate_i and coordinate_q, which nothing reads
# after the loop.

# GOLD
read_slang -I rtl_gold rtl_gold/nyk_cpr_frame_match.v --top nyk_cpr_frame_match
prep -flatten -top nyk_cpr_frame_match
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
expose -dff -evert-dff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*
rename nyk_cpr_frame_match gold
design -stash gold

# GATE
read_slang -I rtl_gate rtl_gate/nyk_cpr_frame_match.v --top nyk_cpr_frame_match_mutant
prep -flatten -top nyk_cpr_frame_match_mutant
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
expose -dff -evert-dff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*
rename nyk_cpr_frame_match_mutant gate
design -stash gate

# MITER
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
rtl_gold
rtl_gate
