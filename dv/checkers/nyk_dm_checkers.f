+incdir+rtl
dv/checkers/nyk_dm_checker.sv
dv/checkers/nyk_dm_bind.sv
-f dv/checkers/nyk_dm_lanes_checkers.f
