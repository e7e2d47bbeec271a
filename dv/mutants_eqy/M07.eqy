# Run from a folder holding gold/ and gate/, copies of the tree with row M07 applied in gate/.
[options]
splitnets on

[gold]
read_slang -I gold/rtl/include --top iocb_write_tracker -G ADDR_WIDTH=8 -G WRITE_TRACKERS=2 -G B_BURSTS=2 -G READ_TRACKERS=2 gold/rtl/common/iocb_fifo.v gold/rtl/common/iocb_free_list.v gold/rtl/common/iocb_onehot_encoder.v gold/rtl/common/iocb_popcount.v gold/rtl/common/iocb_priority_picker.v gold/rtl/common/iocb_rr_picker.v gold/rtl/common/iocb_ram_1r1w.v gold/rtl/common/iocb_copy_reg.v gold/rtl/iocb_write_tracker_entry.v gold/rtl/iocb_write_tracker_request.v gold/rtl/iocb_write_tracker_report.v gold/rtl/iocb_write_tracker_commit.v gold/rtl/iocb_write_tracker_writeback.v gold/rtl/iocb_write_tracker_ack.v gold/rtl/iocb_write_tracker_select.v gold/rtl/iocb_write_tracker.v
hierarchy -check -top iocb_write_tracker
proc
flatten
memory_dff
memory_collect

[gate]
read_slang -I gate/rtl/include --top iocb_write_tracker -G ADDR_WIDTH=8 -G WRITE_TRACKERS=2 -G B_BURSTS=2 -G READ_TRACKERS=2 gate/rtl/common/iocb_fifo.v gate/rtl/common/iocb_free_list.v gate/rtl/common/iocb_onehot_encoder.v gate/rtl/common/iocb_popcount.v gate/rtl/common/iocb_priority_picker.v gate/rtl/common/iocb_rr_picker.v gate/rtl/common/iocb_ram_1r1w.v gate/rtl/common/iocb_copy_reg.v gate/rtl/iocb_write_tracker_entry.v gate/rtl/iocb_write_tracker_request.v gate/rtl/iocb_write_tracker_report.v gate/rtl/iocb_write_tracker_commit.v gate/rtl/iocb_write_tracker_writeback.v gate/rtl/iocb_write_tracker_ack.v gate/rtl/iocb_write_tracker_select.v gate/rtl/iocb_write_tracker.v
hierarchy -check -top iocb_write_tracker
proc
flatten
memory_dff
memory_collect

[match *]
gold-nomatch *device_reg*
gate-nomatch *device_reg*

[strategy pdr]
use sby
engine abc pdr
xprop off
