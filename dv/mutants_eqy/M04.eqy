[options]
splitnets on

[gold]
read_slang -I ../../rtl/include --top iocb_order_table -G ADDR_WIDTH=8 -G ID_WIDTH=2 -G WRITE_TRACKERS=2 -G READ_TRACKERS=2 -G B_BURSTS=2 -G R_BURSTS=2 gold/iocb_order_table_write_entry.v gold/iocb_order_table_read_entry.v gold/iocb_order_table_reads.v gold/iocb_order_table_rows.v gold/iocb_order_table.v
hierarchy -check -top iocb_order_table
proc
flatten
rename -top iocb_order_table

[gate]
read_slang -I ../../rtl/include --top iocb_order_table -G ADDR_WIDTH=8 -G ID_WIDTH=2 -G WRITE_TRACKERS=2 -G READ_TRACKERS=2 -G B_BURSTS=2 -G R_BURSTS=2 gate/iocb_order_table_write_entry.v gate/iocb_order_table_read_entry.v gate/iocb_order_table_reads.v gate/iocb_order_table_rows.v gate/iocb_order_table.v
hierarchy -check -top iocb_order_table
proc
flatten
rename -top iocb_order_table

[match *]
gold-nomatch *read_tail_wait_reg*
gate-nomatch *read_tail_wait_reg*
gold-nomatch *read_found_wait*
gate-nomatch *read_found_wait*
gold-nomatch *read_link_first_reg*
gold-nomatch *any_wait*
gate-nomatch *any_wait*
gate-nomatch *read_link_first_reg*

[strategy induction]
use sby
depth 4
engine smtbmc yices
