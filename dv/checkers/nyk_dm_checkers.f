+incdir+rtl
dv/checkers/nyk_dm_checker.sv
dv/checkers/nyk_dm_bind.sv
