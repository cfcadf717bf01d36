+incdir+rtl
dv/tb/nyk_tb_pkg.sv
dv/dm/tb/nyk_dm_system_tb.sv
dv/dm/tb/nyk_dm_tb.sv
