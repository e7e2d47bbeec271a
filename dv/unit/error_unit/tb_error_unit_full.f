-GWRITE_TRACKERS=128
-GID_WIDTH=8
-f dv/unit/error_unit/tb_error_unit.f
