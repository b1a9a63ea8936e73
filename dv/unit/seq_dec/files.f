-f dv/unit/seq_enc/files.f
-GDecrypt=1
