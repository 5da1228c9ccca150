+define+LZF_BANKS=2
