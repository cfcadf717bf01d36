+incdir+rtl
dv/checkers/nyk_dm_match_checker.sv
dv/checkers/nyk_dm_dematch_checker.sv
dv/checkers/nyk_dm_dematch_lane_checker.sv
dv/checkers/nyk_dm_lanes_bind.sv
