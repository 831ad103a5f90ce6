+define+BLR_SETS=256
-f dv/top.f
