-DBUF_BLOCKS=6144
-f dv/unit/buf/files.f
