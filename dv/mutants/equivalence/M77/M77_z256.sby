[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G LIFT=256 -I rtl_gold rtl_gold/nyk_dm_size_table.v rtl_gold/nyk_dm_deframe.v rtl_gold/nyk_dm_out_pack.v rtl_gold/nyk_dm_out.v rtl_gate/nyk_dm_out.v ram_free.v miter.sv --top nyk_dm_out_miter
prep -top nyk_dm_out_miter
flatten
# The size table's case statement is read as a ROM, whose contents would
# be free in the induction step.
memory_map
# The two copies' word stores read the same free words; the miter proves
# that they take the same requests. The deframer's frame store is shared.
connect -set \gate.u_even_words.free_data \gold.u_even_words.free_data
connect -set \gate.u_odd_words.free_data \gold.u_odd_words.free_data
setundef -undriven -anyseq

[files]
rtl_gold
rtl_gate
ram_free.v
miter.sv
