--top-module tb_snoop_engine
-GWRITE_TRACKERS=8
-GREAD_TRACKERS=8
-f dv/unit/snoop_engine/tb_snoop_engine.f
