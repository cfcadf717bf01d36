+define+NYK_LIFT=64
-f rtl/nyk_fec.f
