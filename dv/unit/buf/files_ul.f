-DBUF_BLOCKS=5120
-DBUF_END_CREDIT=1
-f dv/unit/buf/files.f
