// Binds the distribution matcher checker.

bind nyk_dm nyk_dm_checker #(.LIFT(LIFT)) u_nyk_dm_checker (.*);
