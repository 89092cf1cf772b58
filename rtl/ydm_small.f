-F ydm_files.f
-GNUM_CHANNELS=1
-GNUM_PORTS=2
-GRDQ_DEPTH=32
-GWRQ_DEPTH=24
