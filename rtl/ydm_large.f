-F ydm_files.f
-GNUM_CHANNELS=4
-GNUM_PORTS=6
-GRDQ_DEPTH=64
-GWRQ_DEPTH=48
