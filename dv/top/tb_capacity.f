+define+AR_TABLE_SHIFT=0
-f dv/top/tb.f
