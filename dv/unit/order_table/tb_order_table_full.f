--top-module tb_order_table
-GID_WIDTH=8
-GWRITE_TRACKERS=128
-GREAD_TRACKERS=256
-f dv/unit/order_table/tb_order_table.f
