-f dv/unit/cts/files.f
-GLanes=2
-GNumCtx=256
