[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=256 -I rtl_gold rtl_gold/nyk_dm_dematch_index.v rtl_gate/nyk_dm_dematch_index.v miter.sv --top nyk_dm_dematch_index_miter
prep -top nyk_dm_dematch_index_miter

[files]
rtl_gold
rtl_gate
miter.sv
