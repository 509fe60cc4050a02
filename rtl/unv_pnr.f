// Reduced size for place and route
-f rtl/unv_full.f
-GNUM_IOQ=8
-GNUM_CTX=64
-GBUF_KIB=16
