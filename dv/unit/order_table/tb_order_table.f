+incdir+rtl/include
rtl/common/iocb_copy_reg.v
rtl/iocb_order_table_write_entry.v
rtl/iocb_order_table_read_entry.v
rtl/iocb_order_table_reads.v
rtl/iocb_order_table_rows.v
rtl/iocb_order_table_heads.v
rtl/iocb_order_table.v
dv/unit/order_table/tb_order_table_pkg.sv
dv/unit/order_table/tb_order_table.sv
