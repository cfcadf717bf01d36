[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -I rtl rtl/nyk_crc16.v rtl/nyk_scrambler.v rtl/nyk_enc_fill_table.v rtl/nyk_enc_line.v enc_period.sv --top nyk_enc_formal
prep -top nyk_enc_formal
memory_map
flatten
techmap
setundef -anyseq

[files]
../rtl
enc_period.sv
