--top-module tb_order_table
-GID_WIDTH=6
-GWRITE_TRACKERS=16
-GREAD_TRACKERS=32
-f dv/unit/order_table/tb_order_table.f
