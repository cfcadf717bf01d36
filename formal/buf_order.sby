[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -D RELEASE_ORDER -I rtl rtl/nyk_code_table.v rtl/nyk_buf_read.v rtl/nyk_buf_frame.v rtl/nyk_buf.v ram_free.v buf_ownership.sv --top nyk_buf_formal
prep -top nyk_buf_formal
memory_map
setundef -undriven -anyseq

[files]
../rtl
ram_free.v
buf_ownership.sv
