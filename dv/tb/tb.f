dv/tb/nyk_tb_pkg.sv
dv/tb/nyk_fec_tb.sv
dv/tb/nyk_buf_probe.sv
