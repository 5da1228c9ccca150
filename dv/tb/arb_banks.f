+define+LZF_BANKS=2
-f dv/tb/arb.f
