[tasks]
order commit_files
order_bmc commit_files aig
readorder read_files
readorder_deep read_files

[options]
order: mode prove
order: depth 3
order_bmc: mode bmc
order_bmc: depth 12
readorder: mode bmc
readorder: depth 8
readorder_deep: mode bmc
readorder_deep: depth 12
timeout 600
order: timeout 1800
readorder: timeout 1800
readorder_deep: timeout 14400

[engines]
order: smtbmc bitwuzla
order_bmc: abc bmc3
readorder: smtbmc bitwuzla
readorder_deep: smtbmc bitwuzla

[script]
commit_files: read_slang -I . --top iocb_formal_order_table iocb_formal_order_table.sv iocb_formal_env.sv iocb_order_table.v iocb_order_table_write_entry.v iocb_order_table_read_entry.v iocb_order_table_rows.v iocb_order_table_heads.v iocb_order_table_reads.v iocb_copy_reg.v iocb_commit_order_checker.sv iocb_formal_order_lists.sv iocb_formal_order_table_bind.sv iocb_formal_order_lists_bind.sv
read_files: read_slang -I . --top iocb_formal_order_table iocb_formal_order_table.sv iocb_formal_env.sv iocb_order_table.v iocb_order_table_write_entry.v iocb_order_table_read_entry.v iocb_order_table_rows.v iocb_order_table_heads.v iocb_order_table_reads.v iocb_copy_reg.v iocb_read_order_checker.sv iocb_formal_order_table_bind.sv
prep -top iocb_formal_order_table
read_files: chformal -assert -remove c:*order_point_when_clear*
read_files: chformal -assume -remove c:*retire_eligible*
aig: flatten
aig: techmap t:$shiftx
aig: setundef -anyseq

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_order_table.v
../../rtl/iocb_order_table_write_entry.v
../../rtl/iocb_order_table_read_entry.v
../../rtl/iocb_order_table_rows.v
../../rtl/iocb_order_table_heads.v
../../rtl/iocb_order_table_reads.v
../../rtl/common/iocb_copy_reg.v
../assert/iocb_commit_order_checker.sv
../assert/iocb_read_order_checker.sv
iocb_formal_order_table.sv
iocb_formal_order_table_bind.sv
iocb_formal_order_lists_bind.sv
iocb_formal_order_lists.sv
iocb_formal_env.sv
