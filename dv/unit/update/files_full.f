+define+AR_UPD_TB_TABLE_SHIFT=0
-f dv/unit/update/files.f
