-f dv/unit/cqe/files.f
