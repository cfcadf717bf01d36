// Binds the carrier-phase recovery checkers.

bind nyk_cpr nyk_cpr_checker u_nyk_cpr_checker (.*);

bind nyk_cpr_csr nyk_cpr_csr_checker u_nyk_cpr_csr_checker (.*);

bind nyk_cpr_bps_window nyk_cpr_window_checker #(.PHASES(PHASES)) u_nyk_cpr_window_checker (.*);
