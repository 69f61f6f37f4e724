+define+AR_EM_TB_TABLE_SHIFT=8
-f dv/unit/em/files.f
