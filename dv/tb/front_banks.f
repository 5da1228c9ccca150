+define+LZF_BANKS=2
-f dv/tb/front.f
