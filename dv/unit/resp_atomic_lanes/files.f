-f dv/unit/resp/files.f
