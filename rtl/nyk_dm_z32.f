+define+NYK_LIFT=32
-f rtl/nyk_dm.f
