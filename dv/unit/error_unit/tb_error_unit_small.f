-GWRITE_TRACKERS=8
-GID_WIDTH=4
-f dv/unit/error_unit/tb_error_unit.f
