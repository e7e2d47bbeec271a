[tasks]
order

[options]
mode bmc
depth 11
timeout 600

[engines]
abc bmc3

[script]
read_slang -I . --top iocb_formal_order_table iocb_formal_order_table.sv iocb_formal_env.sv iocb_order_table.v iocb_order_table_write_entry.v iocb_order_table_read_entry.v iocb_order_table_rows.v iocb_commit_order_checker.sv iocb_formal_order_table_bind.sv
prep -top iocb_formal_order_table

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_order_table.v
../../rtl/iocb_order_table_write_entry.v
../../rtl/iocb_order_table_read_entry.v
../../rtl/iocb_order_table_rows.v
../assert/iocb_commit_order_checker.sv
iocb_formal_order_table.sv
iocb_formal_order_table_bind.sv
iocb_formal_env.sv
