// Binds the checkers of the matcher and dematcher lanes.

bind nyk_dm_match nyk_dm_match_checker #(
    .LIFT      (LIFT),
    .LANES     (LANES),
    .INTERLEAVE(INTERLEAVE)
) u_nyk_dm_match_checker (.*);

bind nyk_dm_dematch nyk_dm_dematch_checker #(
    .LIFT      (LIFT),
    .LANES     (LANES),
    .INTERLEAVE(INTERLEAVE)
) u_nyk_dm_dematch_checker (.*);

bind nyk_dm_dematch_lane nyk_dm_dematch_lane_checker #(
    .LIFT(LIFT)
) u_nyk_dm_dematch_lane_checker (.*);
