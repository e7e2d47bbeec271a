--top-module tb_write_tracker
-GWRITE_TRACKERS=128
-GREAD_TRACKERS=256
-GB_BURSTS=128
-f dv/unit/write_tracker/tb_write_tracker.f
