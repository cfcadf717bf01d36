+define+NYK_LIFT=128
-f rtl/nyk_fec.f
