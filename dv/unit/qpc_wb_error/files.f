-f dv/unit/qpc/files.f
