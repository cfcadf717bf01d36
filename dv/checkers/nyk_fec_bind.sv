// Binds the unit checkers that have no bind statement of their own.

// The encoder, sync, decoder, estimator and register checkers are bound in
// their own files.

bind nyk_buf nyk_buf_checker #(.LIFT(LIFT)) u_nyk_buf_checker (.*);

bind nyk_out nyk_out_checker #(.LIFT(LIFT)) u_nyk_out_checker (.*);
