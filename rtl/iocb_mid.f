-GDATA_WIDTH=128
-GID_WIDTH=6
-GWRITE_TRACKERS=16
-GREAD_TRACKERS=32
-f rtl/iocb.f
