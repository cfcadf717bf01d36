[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G LIFT=256 -I rtl_gold rtl_gold/nyk_dm_deframe.v rtl_gate/nyk_dm_deframe.v ram_free.v miter.sv --top nyk_dm_deframe_miter
prep -top nyk_dm_deframe_miter
flatten
# Both frame stores read the same free word; the miter proves that they
# take the same writes.
connect -set \gate.u_frame_store.free_data \gold.u_frame_store.free_data
setundef -undriven -anyseq

[files]
rtl_gold
rtl_gate
ram_free.v
miter.sv
