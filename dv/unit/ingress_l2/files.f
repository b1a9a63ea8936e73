-f dv/unit/ingress/files.f
-GLanes=2
-GNumCtx=256
-GTweakSlot=0
