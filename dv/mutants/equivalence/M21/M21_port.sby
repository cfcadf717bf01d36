[options]
mode cover
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -D PORT_DIFFERENCE -I rtl_gold rtl_gold/nyk_code_table.v rtl_gold/nyk_buf_read.v rtl_gold/nyk_buf_frame.v rtl_gold/nyk_buf.v rtl_gate/nyk_buf.v ram_free.v buf_miter.sv --top nyk_buf_miter
prep -top nyk_buf_miter
memory_map
setundef -undriven -anyseq

[files]
rtl_gold
rtl_gate
ram_free.v
buf_miter.sv
