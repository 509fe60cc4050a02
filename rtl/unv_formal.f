// Smallest size for the proofs
-f rtl/unv_full.f
-GNUM_IOQ=4
-GNUM_CTX=8
-GBUF_KIB=16
-GNUM_RTAGS=4
-GSGL_EN=0
-GPI_EN=0
-GWRR_EN=0
