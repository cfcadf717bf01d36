+incdir+rtl
rtl/nyk_crc16.v
rtl/nyk_csr_counter.v
-f rtl/nyk_cpr_units.f
