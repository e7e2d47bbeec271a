--top-module tb_write_tracker
-GWRITE_TRACKERS=8
-GREAD_TRACKERS=8
-GB_BURSTS=16
-f dv/unit/write_tracker/tb_write_tracker.f
