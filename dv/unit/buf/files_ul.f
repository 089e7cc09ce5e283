-DBUF_BLOCKS=5120
-f dv/unit/buf/files.f
