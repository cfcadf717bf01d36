// Binds the unit checkers that have no bind statement of their own.

// The encoder, sync, decoder, estimator and register checkers are bound in
// their own files.

bind nyk_buf nyk_buf_checker #(.LIFT(LIFT)) u_nyk_buf_checker (.*);

bind nyk_out nyk_out_checker #(.LIFT(LIFT)) u_nyk_out_checker (.*);

bind nyk_ram_1r1w nyk_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_nyk_ram_checker (.*);
