+define+DN_NO_ATOMIC
-f dv/unit/resp/files.f
