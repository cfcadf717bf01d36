// tables
rtl/nyk_dm_inverse_table.v
rtl/nyk_dm_size_table.v
// lanes
rtl/nyk_dm_normalize.v
rtl/nyk_dm_issue.v
rtl/nyk_dm_match_lane.v
rtl/nyk_dm_dematch_lane.v
rtl/nyk_dm_dematch_index.v
// transmit
rtl/nyk_dm_in.v
rtl/nyk_dm_match.v
rtl/nyk_dm_frame.v
// receive
rtl/nyk_dm_deframe.v
rtl/nyk_dm_dematch.v
rtl/nyk_dm_out_pack.v
rtl/nyk_dm_out.v
// registers
rtl/nyk_dm_axil.v
rtl/nyk_dm_csr.v
// top
rtl/nyk_dm.v
