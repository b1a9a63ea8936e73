-f dv/unit/rec_wbuf/files.f
-GLateHitSelect=1
