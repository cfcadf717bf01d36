+incdir+rtl
rtl/nyk_ram_1r1w.v
rtl/nyk_csr_counter.v
-f rtl/nyk_dm_units.f
