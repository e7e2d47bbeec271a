-GDATA_WIDTH=512
-GID_WIDTH=8
-GWRITE_TRACKERS=128
-GREAD_TRACKERS=256
-f rtl/iocb.f
