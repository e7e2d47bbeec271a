--top-module tb_order_table
-GID_WIDTH=4
-GWRITE_TRACKERS=8
-GREAD_TRACKERS=8
-f dv/unit/order_table/tb_order_table.f
