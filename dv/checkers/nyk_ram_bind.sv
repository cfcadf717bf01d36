// RAM wrapper checker for the unit testbenches.
bind nyk_ram_1r1w nyk_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_nyk_ram_checker (.*);
