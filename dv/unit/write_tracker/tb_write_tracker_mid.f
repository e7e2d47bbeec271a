--top-module tb_write_tracker
-GWRITE_TRACKERS=16
-GREAD_TRACKERS=32
-GB_BURSTS=16
-f dv/unit/write_tracker/tb_write_tracker.f
