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
read_slang --no-implicit-memories -D NYK_LIFT=32 -I rtl_gold rtl_gold/nyk_csr_counter.v rtl_gold/nyk_csr.v --top nyk_csr
prep -flatten -top nyk_csr
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
expose -dff -evert-dff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*
rename nyk_csr gold
design -stash gold

# GATE
read_slang --no-implicit-memories -D NYK_LIFT=32 -I rtl_gate rtl_gate/nyk_csr_counter.v rtl_gate/nyk_csr.v --top nyk_csr_mutant
prep -flatten -top nyk_csr_mutant
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
expose -dff -evert-dff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*
rename nyk_csr_mutant gate
design -stash gate

# MITER
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
rtl_gold
rtl_gate
