-GDATA_WIDTH=64
-GID_WIDTH=4
-GWRITE_TRACKERS=8
-GREAD_TRACKERS=8
-f rtl/iocb.f
