--top-module tb_snoop_engine
-GWRITE_TRACKERS=128
-GREAD_TRACKERS=256
-f dv/unit/snoop_engine/tb_snoop_engine.f
