--top-module tb_snoop_engine
-GWRITE_TRACKERS=16
-GREAD_TRACKERS=32
-f dv/unit/snoop_engine/tb_snoop_engine.f
