[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D NYK_LIFT=32 -I rtl_gold rtl_gold/nyk_sync_request.v rtl_gold/nyk_sync_start.v rtl_gold/nyk_sync_tracker.v rtl_gate/nyk_sync_tracker.v miter.sv --top nyk_sync_tracker_miter
prep -top nyk_sync_tracker_miter

[files]
rtl_gold
rtl_gate
miter.sv
