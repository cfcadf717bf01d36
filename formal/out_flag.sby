[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D NYK_LIFT=32 -I rtl rtl/nyk_out.v out_flag.sv --top nyk_out_formal
prep -top nyk_out_formal
memory_map
flatten
techmap
setundef -anyseq

[files]
../rtl
out_flag.sv
