+incdir+rtl
dv/tb/nyk_tb_pkg.sv
dv/cpr/tb/nyk_cpr_tb_pkg.sv
dv/cpr/tb/nyk_cpr_tb.sv
