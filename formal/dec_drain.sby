[options]
mode prove
depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -D DRAIN -I rtl rtl/nyk_code_table.v rtl/nyk_ram_1r1w.v rtl/nyk_dec_shifter.v rtl/nyk_dec_cnu.v rtl/nyk_dec_datapath.v rtl/nyk_dec_rotation.v rtl/nyk_dec_issue.v rtl/nyk_dec_frame.v rtl/nyk_dec_lane.v rtl/nyk_dec_check.v rtl/nyk_dec.v dec_lanes.sv --top nyk_dec_lanes_formal
prep -top nyk_dec_lanes_formal
flatten
cutpoint w:*row_nonzero_reg w:*row_unsteady_reg
opt_clean
memory_map
opt -fast
setundef -anyseq

[files]
../rtl
dec_lanes.sv
