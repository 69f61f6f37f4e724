+define+AR_TABLE_SHIFT=6
-f dv/top/tb.f
