-f dv/unit/aes_enc/files.f
-GInverse=1
