+incdir+rtl
dv/checkers/nyk_cpr_checker.sv
dv/checkers/nyk_cpr_csr_checker.sv
dv/checkers/nyk_cpr_window_checker.sv
dv/checkers/nyk_cpr_bind.sv
