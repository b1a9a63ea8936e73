-f dv/unit/egress/files.f
-GLanes=2
