[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=128 -I rtl_gold ram_free.v rtl_gold/nyk_dm_frame.v rtl_gate/nyk_dm_frame.v miter.sv --top nyk_dm_frame_miter
prep -top nyk_dm_frame_miter
setundef -undriven -anyseq

[files]
rtl_gold
rtl_gate
miter.sv
ram_free.v
