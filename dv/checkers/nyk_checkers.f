+incdir+rtl
dv/checkers/nyk_enc_checker.sv
dv/checkers/nyk_sync_checker.sv
dv/checkers/nyk_buf_checker.sv
dv/checkers/nyk_dec_checker.sv
dv/checkers/nyk_est_checker.sv
dv/checkers/nyk_out_checker.sv
dv/checkers/nyk_csr_checker.sv
dv/checkers/nyk_ram_checker.sv
dv/checkers/nyk_fec_bind.sv
