[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/nyk_cpr_frame_track.v cpr_frame_fix.sv --top nyk_cpr_frame_fix_formal
prep -top nyk_cpr_frame_fix_formal
memory_map

[files]
../rtl
cpr_frame_fix.sv
