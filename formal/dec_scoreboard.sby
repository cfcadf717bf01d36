[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -I rtl rtl/nyk_code_table.v rtl/nyk_dec_issue.v rtl/nyk_dec_frame.v dec_scoreboard.sv --top nyk_dec_formal
prep -top nyk_dec_formal
memory_map
flatten
techmap
setundef -anyseq

[files]
../rtl
dec_scoreboard.sv
